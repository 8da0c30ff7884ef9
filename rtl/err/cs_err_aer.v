module cs_err_aer #(
    parameter integer IS_USP = 1
) (
    clk,
    rst_n,
    aer_hot_reset,
    aer_evt_p1,
    aer_hlog_valid_p1,
    aer_hlog_p1,
    aer_ctl,
    aer_usp_bc_serr,
    acc_valid,
    acc_write,
    acc_dw,
    acc_wdata,
    acc_be,
    aer_rdata_p2,
    aer_devsts_set,
    aer_sts_set,
    aer_ecrc_chk,
    aer_pend,
    aer_taken,
    aer_unc_any,
    aer_unc_req,
    aer_logged
);

  /* verilator lint_off UNUSEDPARAM */  // shared include files, most fields unused here
  `include "cs_params.vh"
  `include "cs_err.vh"
  `include "cs_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire aer_hot_reset;

  input wire [CS_EVT_W-1:0] aer_evt_p1;
  input wire aer_hlog_valid_p1;
  input wire [CS_HDR_BITS-1:0] aer_hlog_p1;
  input wire [CS_FNCTL_W-1:0] aer_ctl;
  input wire aer_usp_bc_serr;

  input wire acc_valid;
  input wire acc_write;
  input wire [CS_AER_DW_W-1:0] acc_dw;
  input wire [CS_REG_W-1:0] acc_wdata;
  input wire [CS_REG_BE_W-1:0] acc_be;
  output reg [CS_REG_W-1:0] aer_rdata_p2;

  output reg [CS_DEVSTS_W-1:0] aer_devsts_set;
  output reg [CS_STSSET_W-1:0] aer_sts_set;
  output wire aer_ecrc_chk;
  output wire [CS_SEV_W-1:0] aer_pend;
  input wire [CS_SEV_W-1:0] aer_taken;
  output reg aer_unc_any;
  output reg aer_unc_req;
  output reg [CS_SEV_W-1:0] aer_logged;

  localparam [0:0] USP = IS_USP[0];
  localparam [CS_CFG_DW_W+1:0] NEXT_CAP = USP ? CS_CFG_VSEC_CAP : CS_CFG_ACS_CAP;

  localparam integer DW_W = CS_AER_DW_W;
  localparam [DW_W-1:0] DW_HDR = CS_AER_HDR[DW_W+1:2];
  localparam [DW_W-1:0] DW_UE_STS = CS_AER_UE_STS[DW_W+1:2];
  localparam [DW_W-1:0] DW_UE_MASK = CS_AER_UE_MASK[DW_W+1:2];
  localparam [DW_W-1:0] DW_UE_SEV = CS_AER_UE_SEV[DW_W+1:2];
  localparam [DW_W-1:0] DW_CE_STS = CS_AER_CE_STS[DW_W+1:2];
  localparam [DW_W-1:0] DW_CE_MASK = CS_AER_CE_MASK[DW_W+1:2];
  localparam [DW_W-1:0] DW_CTL = CS_AER_CTL[DW_W+1:2];
  localparam [DW_W-1:0] DW_HLOG0 = CS_AER_HLOG[DW_W+1:2];
  localparam [DW_W-1:0] DW_HLOG1 = DW_HLOG0 + 1'b1;
  localparam [DW_W-1:0] DW_HLOG2 = DW_HLOG1 + 1'b1;
  localparam [DW_W-1:0] DW_HLOG3 = DW_HLOG2 + 1'b1;
  localparam integer UE_W = CS_AER_UE_W;
  localparam integer CE_W = CS_AER_CE_W;
  localparam [UE_W-1:0] UR_BIT = {{(UE_W - 1) {1'b0}}, 1'b1} << CS_EVT_UR;
  localparam [UE_W-1:0] ACS_BIT = {{(UE_W - 1) {1'b0}}, 1'b1} << CS_EVT_ACS;
  localparam [UE_W-1:0] CA_BIT = {{(UE_W - 1) {1'b0}}, 1'b1} << CS_EVT_CPL_ABORT;
  // errors of the switch's own answers to a slot's requests
  localparam [UE_W-1:0] REQ_ERRORS = UR_BIT | ACS_BIT | CA_BIT;

  reg [UE_W-1:0] ue_sts_q;
  reg [UE_W-1:0] ue_mask_q;
  reg [UE_W-1:0] ue_sev_q;
  reg [CE_W-1:0] ce_sts_q;
  reg [CE_W-1:0] ce_mask_q;
  reg [CS_AER_FEP_W-1:0] fep_q;
  reg ecrc_chk_q;
  reg [CS_HDR_BITS-1:0] hlog_q;
  reg [CS_SEV_W-1:0] pend_q;

  wire wr = acc_valid && acc_write;
  wire [CS_REG_W-1:0] bit_en = {{8{acc_be[3]}}, {8{acc_be[2]}}, {8{acc_be[1]}}, {8{acc_be[0]}}};
  wire [CS_REG_W-1:0] w1c = acc_wdata & bit_en;

  // new events
  wire [UE_W-1:0] ue_evt = aer_evt_p1[0+:UE_W] & CS_AER_UE_SUP;
  wire [CE_W-1:0] ce_evt = aer_evt_p1[CS_EVT_COR_LSB+:CE_W] & CS_AER_CE_SUP;
  wire [UE_W-1:0] ue_open = ue_evt & ~ue_mask_q;
  wire [CE_W-1:0] ce_open = ce_evt & ~ce_mask_q;
  wire ur_quiet = !aer_ctl[CS_FNCTL_URRE];
  wire [UE_W-1:0] ue_report = ue_open & ~(ur_quiet ? UR_BIT : {UE_W{1'b0}});
  wire fatal_new = |(ue_report & ue_sev_q);
  wire nf_new = |(ue_report & ~ue_sev_q);
  wire cor_new = |ce_open;
  wire cmd_serr = aer_ctl[CS_FNCTL_CMD_SERR];
  wire path_ok = USP || aer_usp_bc_serr;
  wire send_fatal = fatal_new && (aer_ctl[CS_FNCTL_FERE] || cmd_serr) && path_ok;
  wire send_nf = nf_new && (aer_ctl[CS_FNCTL_NFERE] || cmd_serr) && path_ok;
  wire send_cor = cor_new && aer_ctl[CS_FNCTL_CERE] && path_ok;
  wire first_free = !ue_sts_q[fep_q];
  reg [CS_AER_FEP_W-1:0] first_bit;
  integer index;

  always @(*) begin
    first_bit = {CS_AER_FEP_W{1'b0}};
    for (index = UE_W - 1; index >= 0; index = index - 1) begin
      if (ue_open[index]) first_bit = index[CS_AER_FEP_W-1:0];
    end
  end

  // status, mask, severity and log
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_sts_q   <= {UE_W{1'b0}};
      ue_mask_q  <= CS_AER_UE_MASK_RESET;
      ue_sev_q   <= CS_AER_UE_SEV_RESET;
      ce_sts_q   <= {CE_W{1'b0}};
      ce_mask_q  <= CS_AER_CE_MASK_RESET;
      fep_q      <= {CS_AER_FEP_W{1'b0}};
      ecrc_chk_q <= 1'b0;
    end else begin
      ue_sts_q <= ue_evt | (ue_sts_q & ~((wr && acc_dw == DW_UE_STS) ? w1c : {UE_W{1'b0}}));
      ce_sts_q <= ce_evt | (ce_sts_q & ~((wr && acc_dw == DW_CE_STS) ? w1c[CE_W-1:0] : {CE_W{1'b0}}));
      if (wr && acc_dw == DW_UE_MASK)
        ue_mask_q <= (ue_mask_q & ~bit_en) | (acc_wdata & bit_en & CS_AER_UE_SUP);
      if (wr && acc_dw == DW_UE_SEV)
        ue_sev_q <= (ue_sev_q & ~bit_en) | (acc_wdata & bit_en & CS_AER_UE_SUP);
      if (wr && acc_dw == DW_CE_MASK)
        ce_mask_q <= (ce_mask_q & ~bit_en[CE_W-1:0]) | (acc_wdata[CE_W-1:0] & bit_en[CE_W-1:0] & CS_AER_CE_SUP);
      if (wr && acc_dw == DW_CTL && acc_be[1]) ecrc_chk_q <= acc_wdata[CS_AER_CTL_ECRC_CHK_EN];
      if (first_free && (|ue_open)) fep_q <= first_bit;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hlog_q <= {CS_HDR_BITS{1'b0}};
    else if (first_free && (|ue_open))
      hlog_q <= aer_hlog_valid_p1 ? aer_hlog_p1 : {CS_HDR_BITS{1'b0}};
  end

  // message requests, coalesced while one of the kind is pending
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q         <= {CS_SEV_W{1'b0}};
      aer_devsts_set <= {CS_DEVSTS_W{1'b0}};
      aer_sts_set    <= {CS_STSSET_W{1'b0}};
      aer_unc_any    <= 1'b0;
      aer_unc_req    <= 1'b0;
      aer_logged     <= {CS_SEV_W{1'b0}};
    end else begin
      // status and log are sticky, requests not yet sent are not
      if (aer_hot_reset) pend_q <= {CS_SEV_W{1'b0}};
      else pend_q <= (pend_q & ~aer_taken) | {send_fatal, send_nf, send_cor};
      aer_devsts_set <= {ue_evt[CS_EVT_UR], |(ue_evt & ue_sev_q), |(ue_evt & ~ue_sev_q), |ce_evt};
      aer_sts_set[CS_STSSET_SSE] <= (send_fatal || send_nf) && cmd_serr;
      aer_sts_set[CS_STSSET_DPE] <= USP && aer_evt_p1[CS_EVT_POISONED];
      aer_sts_set[CS_STSSET_SEC_RSE] <= 1'b0;
      aer_sts_set[CS_STSSET_SEC_DPE] <= !USP && aer_evt_p1[CS_EVT_POISONED];
      aer_unc_any <= |(ue_open & ~REQ_ERRORS);
      aer_unc_req <= |(ue_open & REQ_ERRORS);
      aer_logged <= {fatal_new, nf_new, cor_new};
    end
  end

  // read data
  reg [CS_REG_W-1:0] rdata;
  always @(*) begin
    case (acc_dw)
      DW_HDR: rdata = {NEXT_CAP, CS_AER_CAP_VER, CS_AER_CAP_ID};
      DW_UE_STS: rdata = ue_sts_q;
      DW_UE_MASK: rdata = ue_mask_q;
      DW_UE_SEV: rdata = ue_sev_q;
      DW_CE_STS: rdata = {{(CS_REG_W - CE_W) {1'b0}}, ce_sts_q};
      DW_CE_MASK: rdata = {{(CS_REG_W - CE_W) {1'b0}}, ce_mask_q};
      DW_CTL: begin
        rdata = {CS_REG_W{1'b0}};
        rdata[CS_AER_CTL_FEP_LSB+:CS_AER_FEP_W] = fep_q;
        rdata[CS_AER_CTL_ECRC_CHK_CAP] = 1'b1;
        rdata[CS_AER_CTL_ECRC_CHK_EN] = ecrc_chk_q;
      end
      DW_HLOG0: rdata = hlog_q[0*CS_DW_BITS+:CS_DW_BITS];
      DW_HLOG1: rdata = hlog_q[1*CS_DW_BITS+:CS_DW_BITS];
      DW_HLOG2: rdata = hlog_q[2*CS_DW_BITS+:CS_DW_BITS];
      DW_HLOG3: rdata = hlog_q[3*CS_DW_BITS+:CS_DW_BITS];
      default: rdata = {CS_REG_W{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) aer_rdata_p2 <= {CS_REG_W{1'b0}};
    else aer_rdata_p2 <= acc_valid ? rdata : {CS_REG_W{1'b0}};
  end

  assign aer_ecrc_chk = ecrc_chk_q;
  assign aer_pend = pend_q;

endmodule
