// header event, parser to admission
localparam KP_HE_PORT_LSB = 0;
localparam KP_HE_PRIO_LSB = 2;
localparam KP_HE_ROCE = 5;
localparam KP_HE_QPN_LSB = 6;
localparam KP_HE_OPCODE_LSB = 30;
localparam KP_HE_PSN_LSB = 38;
localparam KP_HE_IPV_LSB = 62;
localparam KP_HE_L3OFF_LSB = 64;
localparam KP_HE_ECN_LSB = 69;
localparam KP_HE_CELLS_LSB = 71;
localparam KP_HE_READRSP = 79;
localparam KP_HE_W = 80;

// rc read response opcodes, first to only
localparam [7:0] KP_BTH_READ_RSP_FIRST = 8'h0D;
localparam [7:0] KP_BTH_READ_RSP_ONLY = 8'h10;

// ip version codes
localparam [1:0] KP_IPV_NONE = 2'd0;
localparam [1:0] KP_IPV_4 = 2'd1;
localparam [1:0] KP_IPV_6 = 2'd2;

// ecn codepoints
localparam [1:0] KP_ECN_NOT_ECT = 2'b00;
localparam [1:0] KP_ECN_ECT1 = 2'b01;
localparam [1:0] KP_ECN_ECT0 = 2'b10;
localparam [1:0] KP_ECN_CE = 2'b11;

// admission decision, admission to link
localparam KP_DEC_PORT_LSB = 0;
localparam KP_DEC_ADMIT = 2;
localparam KP_DEC_QPRIO_LSB = 3;
localparam KP_DEC_APRIO_LSB = 6;
localparam KP_DEC_CELLS_LSB = 9;
localparam KP_DEC_ROCE = 17;
localparam KP_DEC_QPN_LSB = 18;
localparam KP_DEC_GEN_LSB = 42;
localparam KP_DEC_OPCODE_LSB = 46;
localparam KP_DEC_PSN_LSB = 54;
localparam KP_DEC_CEIN = 78;
localparam KP_DEC_MARK = 79;
localparam KP_DEC_IPV_LSB = 80;
localparam KP_DEC_L3OFF_LSB = 82;
localparam KP_DEC_QPCHG = 87;
localparam KP_DEC_ENQD_LSB = 88;
localparam KP_DEC_CARVE = 102;
localparam KP_DEC_W = 103;

// verdict, icrc to link
localparam KP_VD_PORT_LSB = 0;
localparam KP_VD_GOOD = 2;
localparam KP_VD_REASON_LSB = 3;
localparam KP_VD_W = 6;

localparam [2:0] KP_VR_OK = 3'd0;
localparam [2:0] KP_VR_FCS = 3'd1;
localparam [2:0] KP_VR_OVERSIZE = 3'd2;
localparam [2:0] KP_VR_ABORT = 3'd3;
localparam [2:0] KP_VR_IPCSUM = 3'd4;
localparam [2:0] KP_VR_ICRC = 3'd5;
localparam [2:0] KP_VR_LENGTH = 3'd6;

// host metadata on tuser, first beat except the ecc flag on the last beat
localparam KP_HM_PORT_LSB = 0;
localparam KP_HM_QPRIO_LSB = 2;
localparam KP_HM_LEN_LSB = 5;
localparam KP_HM_ROCE = 19;
localparam KP_HM_QPN_LSB = 20;
localparam KP_HM_GEN_LSB = 44;
localparam KP_HM_OPCODE_LSB = 48;
localparam KP_HM_PSN_LSB = 56;
localparam KP_HM_CEIN = 80;
localparam KP_HM_MARK = 81;
localparam KP_HM_CELLS_LSB = 82;
localparam KP_HM_APRIO_LSB = 90;
localparam KP_HM_META_W = 93;
localparam KP_HM_TELEM = 93;
localparam KP_HM_ECC = 95;
localparam KP_HOST_USER_W = 96;

// packet descriptor, the host metadata from the length field on, then the
// fields the read pipeline and the releases need
localparam KP_PD_META_LSB = 0;
localparam KP_PD_META_W = KP_HM_META_W - KP_HM_LEN_LSB;
localparam KP_PD_IPV_LSB = KP_PD_META_LSB + KP_PD_META_W;
localparam KP_PD_L3OFF_LSB = KP_PD_IPV_LSB + 2;
localparam KP_PD_ENQD_LSB = KP_PD_L3OFF_LSB + KP_L3OFF_W;
localparam KP_PD_CARVE = KP_PD_ENQD_LSB + KP_DEPTH_W;
localparam KP_PD_W = KP_PD_CARVE + 1;

// read sideband, walker through the banks to the host output
localparam KP_RS_FIRST = 0;
localparam KP_RS_LAST = 1;
localparam KP_RS_BYTES_LSB = 2;
localparam KP_RS_META_LSB = 9;
localparam KP_RS_IPV_LSB = 102;
localparam KP_RS_L3OFF_LSB = 104;
localparam KP_RS_ENQD_LSB = 109;
localparam KP_RS_W = 123;

// telemetry trailer, a big-endian word in place of the fcs
localparam KP_TT_DEQD_LSB = 0;
localparam KP_TT_ENQD_LSB = 14;
localparam KP_TT_W = 32;

// release tag, echoed by the banks when a read is performed
localparam KP_RL_PORT_LSB = 0;
localparam KP_RL_APRIO_LSB = 2;
localparam KP_RL_CARVE = 5;
localparam KP_RL_W = 6;

// credit return stream and qp credit operation
localparam KP_CR_QPN_LSB = 0;
localparam KP_CR_GEN_LSB = 24;
localparam KP_CR_CELLS_LSB = 32;
localparam KP_CR_CELLS_W = 16;

// rollback uncharge, link to qp context
localparam KP_UN_QPN_LSB = 0;
localparam KP_UN_GEN_LSB = 24;
localparam KP_UN_CELLS_LSB = 28;
localparam KP_UN_W = 36;

// pause event, ingress control frame decoder to pfc reception
localparam KP_PE_ENABLE_LSB = 0;
localparam KP_PE_TIME_LSB = 8;
localparam KP_PE_W = 136;

// cnp request stream
localparam KP_CNP_QPN_LSB = 0;
localparam KP_CNP_PORT_LSB = 24;

// qp context entry
localparam KP_QE_VALID = 0;
localparam KP_QE_TAG_LSB = 1;
localparam KP_QE_GEN_LSB = 13;
localparam KP_QE_OVR_EN = 17;
localparam KP_QE_OVR_PRIO_LSB = 18;
localparam KP_QE_LIMIT_LSB = 21;
localparam KP_QE_LIMIT_W = 14;
localparam KP_QE_OCC_LSB = 35;
localparam KP_QE_OCC_W = 15;
localparam KP_QE_CNP_RECENT = 50;
localparam KP_QE_CNP_TIME_LSB = 51;

// per port-priority drop reasons
localparam KP_DROP_REASONS = 4;
localparam [1:0] KP_DR_POOL = 2'd0;
localparam [1:0] KP_DR_CAP = 2'd1;
localparam [1:0] KP_DR_QPLIMIT = 2'd2;
localparam [1:0] KP_DR_DROPMODE = 2'd3;
