+incdir+rtl/kp_icrc
rtl/kp_icrc/kp_icrc_hdr.v
rtl/kp_icrc/kp_icrc_csum.v
rtl/kp_icrc/kp_icrc_crc.v
rtl/kp_icrc/kp_icrc.v
