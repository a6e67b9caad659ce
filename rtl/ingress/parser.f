rtl/ingress/ut_crc32.sv
rtl/ingress/ut_rx_parser.sv
