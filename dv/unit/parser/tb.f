../../../rtl/pkg/ut_pkg.sv
../../../rtl/ingress/ut_crc32.sv
../../../rtl/ingress/ut_rx_parser.sv
tb_parser.sv
