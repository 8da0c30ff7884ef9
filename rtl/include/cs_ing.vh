// info record of one tlp, header pipeline to link stage
localparam integer CS_IR_HDR_LSB = 0;
localparam integer CS_IR_HPAR_LSB = 128;
localparam integer CS_IR_INL_LSB = 132;
localparam integer CS_IR_HDR4_BIT = 164;
localparam integer CS_IR_TD_BIT = 165;
localparam integer CS_IR_EP_BIT = 166;
localparam integer CS_IR_DATA_BIT = 167;
localparam integer CS_IR_LEN_LSB = 168;
localparam integer CS_IR_CLS_LSB = 178;
localparam integer CS_IR_TGT_LSB = 180;
localparam integer CS_IR_TMASK_LSB = 184;
localparam integer CS_IR_DCRED_LSB = 194;
localparam integer CS_IR_STAMP_LSB = 200;
localparam integer CS_IR_NCELLS_LSB = 212;
localparam integer CS_IR_ACT_LSB = 216;
localparam integer CS_IR_ERRMSG_BIT = 219;
localparam integer CS_IR_LK_BIT = 220;
localparam integer CS_IR_LKTBL_LSB = 221;
localparam integer CS_IR_UPALSO_BIT = 225;
localparam integer CS_IR_INJ_BIT = 226;
localparam integer CS_IR_TRACK_BIT = 227;
localparam integer CS_IR_CID_LSB = 228;
localparam integer CS_IR_BCNT_LSB = 244;
localparam integer CS_IR_LADDR_LSB = 256;
localparam integer CS_IR_MGMT_BIT = 263;
localparam integer CS_IR_CONV_BIT = 264;
localparam integer CS_IR_RCRED_LSB = 265;
localparam integer CS_IR_MSGFN_LSB = 274;
localparam integer CS_IR_MSGFWD_BIT = 278;
localparam integer CS_IR_W = 279;
localparam integer CS_IR_RCRED_W = 9;
localparam integer CS_IR_MSGFN_W = 4;

localparam integer CS_IR_TMASK_W = CS_MAX_SLOTS + 2;
localparam integer CS_IR_BCNT_W = 12;
localparam integer CS_IR_LADDR_W = 7;

// route action
localparam [2:0] CS_ACT_FWD = 3'd0;
localparam [2:0] CS_ACT_CPL_UR = 3'd1;
localparam [2:0] CS_ACT_CPL_CA = 3'd2;
localparam [2:0] CS_ACT_DROP_UR = 3'd3;
localparam [2:0] CS_ACT_DROP_ACS = 3'd4;
localparam [2:0] CS_ACT_MALF = 3'd5;
localparam [2:0] CS_ACT_UNEXP = 3'd6;
localparam [2:0] CS_ACT_CPL_ABORT = 3'd7;

// end record, written at the last beat, ecrc verdict two cycles behind it when
// the check bit is set
localparam integer CS_ER_BAD_BIT = 0;
localparam integer CS_ER_LENERR_BIT = 1;
localparam integer CS_ER_ECHK_BIT = 2;
localparam integer CS_ER_DIGEST_LSB = 3;
localparam integer CS_ER_W = 35;

// descriptor bit taken from the spare field: commit returns no local credits
localparam integer CS_D_NOCRED_BIT = CS_D_SPARE_LSB;

// widths at the unit ports
localparam integer CS_ING_CPL_HDR_W = 3 * CS_DW_BITS;
localparam integer CS_ING_HEAD_W = 5 * CS_DW_BITS;
localparam integer CS_ING_TBL_W = 4;
localparam integer CS_ING_MSG_CODE_W = 8;
localparam integer CS_ING_KIND_W = 16;

// header fields of dword 0
localparam integer CS_ING_FMT_W = 3;
localparam integer CS_ING_TYPE_W = 5;

// ingress fifo depths
localparam integer CS_ING_TLP_DEPTH = 8;
localparam integer CS_ING_TLP_PTR_W = 3;
localparam integer CS_ING_CHUNK_DEPTH = 8;
localparam integer CS_ING_CHUNK_PTR_W = 3;

// cells of a tlp with payload, zero for inline or no payload
function automatic [3:0] ing_cells_of;
  input tlp_has_data;
  input [9:0] tlp_len;
  /* verilator lint_off UNUSEDSIGNAL */  // the quotient is all that is kept
  reg [9:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    rounded = tlp_len + 10'd15;
    if (tlp_has_data && tlp_len > 10'd1 && tlp_len <= 10'd128) ing_cells_of = rounded[7:4];
    else ing_cells_of = 4'd0;
  end
endfunction

// park slots of an upstream ingress, for later parts of redirected peer
// reads that wait for their earlier parts
localparam integer CS_ING_PARK = 4;
localparam integer CS_ING_PARK_SLOT_W = 2;
localparam integer CS_ING_PARK_CNT_W = 3;
localparam integer CS_ING_PARK_HITS_W = 4;
