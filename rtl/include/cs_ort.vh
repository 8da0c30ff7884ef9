// needs cs_params.vh and cs_tlp.vh first

// entry kinds
localparam [1:0] CS_ORT_KIND_RD = 2'd0;
localparam [1:0] CS_ORT_KIND_WR = 2'd1;
localparam [1:0] CS_ORT_KIND_AT = 2'd2;
localparam integer CS_ORT_KIND_W = 2;

// payload row: kind above the request header
localparam integer CS_ORT_ROW_W = CS_HDR_BITS + CS_ORT_KIND_W;

// per-path and per-table entry counts
localparam integer CS_ORT_CNT_W = CS_ORT_UP_IDX_W + 1;

// walk, offer and pending-update depths
localparam integer CS_ORT_WALK_DEPTH = 4;
localparam integer CS_ORT_OFFER_DEPTH = 6;
localparam integer CS_ORT_PEND_DEPTH = 8;
localparam integer CS_ORT_STALE_CNT_W = 16;

// A quarantined key is released two to three ticks after the last copy of its
// request was sent, so 20,000 to 30,000 cycles at 400 MHz (50 to 75 us).
localparam integer CS_ORT_QUAR_TICK = 10000;

// request header fields of the 128-bit header, dword 0 in bits 31:0
/* verilator lint_off UNUSEDSIGNAL */  // the functions take the whole header
function automatic [CS_TAG_W-1:0] cs_ort_req_tag;
  input [CS_HDR_BITS-1:0] hdr;
  begin
    cs_ort_req_tag = {hdr[CS_H0_T9_BIT], hdr[CS_H0_T8_BIT], hdr[32+CS_H1_TAG_LSB+:8]};
  end
endfunction

function automatic [CS_KEY_W-1:0] cs_ort_req_key;
  input [CS_HDR_BITS-1:0] hdr;
  begin
    cs_ort_req_key = {hdr[32+CS_H1_RID_LSB+:CS_RID_W], cs_ort_req_tag(hdr)};
  end
endfunction

// key of a completion, from its first three header dwords
function automatic [CS_KEY_W-1:0] cs_ort_cpl_key;
  input [95:0] hdr;
  begin
    cs_ort_cpl_key = {
      hdr[64+CS_C2_RID_LSB+:CS_RID_W],
      hdr[CS_H0_T9_BIT],
      hdr[CS_H0_T8_BIT],
      hdr[64+CS_C2_TAG_LSB+:8]
    };
  end
endfunction

function automatic [CS_ORT_KIND_W-1:0] cs_ort_req_kind;
  input [CS_HDR_BITS-1:0] hdr;
  reg [4:0] tlp_type;
  begin
    tlp_type = hdr[CS_H0_TYPE_LSB+:5];
    if (tlp_type == CS_TYPE_FETCHADD || tlp_type == CS_TYPE_SWAP || tlp_type == CS_TYPE_CAS)
      cs_ort_req_kind = CS_ORT_KIND_AT;
    else if (hdr[CS_H0_FMT_LSB+1]) cs_ort_req_kind = CS_ORT_KIND_WR;
    else cs_ort_req_kind = CS_ORT_KIND_RD;
  end
endfunction

// leading disabled bytes of the first dword
function automatic [1:0] cs_ort_lead_bytes;
  input [3:0] first_be;
  begin
    if (first_be[0]) cs_ort_lead_bytes = 2'd0;
    else if (first_be[1]) cs_ort_lead_bytes = 2'd1;
    else if (first_be[2]) cs_ort_lead_bytes = 2'd2;
    else if (first_be[3]) cs_ort_lead_bytes = 2'd3;
    else cs_ort_lead_bytes = 2'd0;
  end
endfunction

// byte count the first completion of the request will carry
function automatic [CS_BCNT_W-1:0] cs_ort_req_bcnt;
  input [CS_HDR_BITS-1:0] hdr;
  reg [4:0] tlp_type;
  reg [CS_BCNT_W-1:0] dwords;
  reg [3:0] first_be;
  reg [3:0] last_be;
  reg [1:0] trail;
  begin
    tlp_type = hdr[CS_H0_TYPE_LSB+:5];
    dwords = {2'b00, hdr[CS_H0_LEN_LSB+:CS_LEN_W] == 10'd0, hdr[CS_H0_LEN_LSB+:CS_LEN_W]};
    first_be = hdr[32+CS_H1_FBE_LSB+:4];
    last_be = hdr[32+CS_H1_LBE_LSB+:4];
    if (last_be[3]) trail = 2'd0;
    else if (last_be[2]) trail = 2'd1;
    else if (last_be[1]) trail = 2'd2;
    else trail = 2'd3;
    if (tlp_type == CS_TYPE_FETCHADD || tlp_type == CS_TYPE_SWAP) cs_ort_req_bcnt = dwords << 2;
    else if (tlp_type == CS_TYPE_CAS) cs_ort_req_bcnt = dwords << 1;
    else if (tlp_type != CS_TYPE_MEM && tlp_type != CS_TYPE_MEM_LK) cs_ort_req_bcnt = 13'd4;
    else if (dwords == 13'd1) begin
      casez (first_be)
        4'b1??1: cs_ort_req_bcnt = 13'd4;
        4'b01?1: cs_ort_req_bcnt = 13'd3;
        4'b1?10: cs_ort_req_bcnt = 13'd3;
        4'b0011: cs_ort_req_bcnt = 13'd2;
        4'b0110: cs_ort_req_bcnt = 13'd2;
        4'b1100: cs_ort_req_bcnt = 13'd2;
        default: cs_ort_req_bcnt = 13'd1;
      endcase
    end else
      cs_ort_req_bcnt = (dwords << 2) - {11'd0, cs_ort_lead_bytes(first_be)} - {11'd0, trail};
  end
endfunction

// low seven bits of the first enabled byte address of a memory request
function automatic [6:0] cs_ort_req_laddr;
  input [CS_HDR_BITS-1:0] hdr;
  reg [31:0] addr_dword;
  begin
    addr_dword = hdr[CS_H0_FMT_LSB] ? hdr[96+:32] : hdr[64+:32];
    cs_ort_req_laddr = {addr_dword[6:2], cs_ort_lead_bytes(hdr[32+CS_H1_FBE_LSB+:4])};
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */
