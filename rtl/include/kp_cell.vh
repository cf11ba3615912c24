// cell bus error flags, valid on the last cell
localparam KP_CERR_W = 3;
localparam KP_CERR_FCS = 0;
localparam KP_CERR_OVERSIZE = 1;
localparam KP_CERR_ABORT = 2;

// cell index fields
localparam KP_CIDX_ROW_LSB = 0;
localparam KP_CIDX_BANK_LSB = 11;
