rtl/kp_parser/kp_parser_hdr.v
rtl/kp_parser/kp_parser.v
