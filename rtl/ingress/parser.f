ut_crc32.sv
ut_rx_parser.sv
