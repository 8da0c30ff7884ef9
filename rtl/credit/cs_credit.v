module cs_credit #(
    parameter integer NUM_SLOTS = 8,
    parameter [23:0] UP_RSV_HDR = {8'd32, 8'd32, 8'd32},
    parameter [35:0] UP_RSV_DATA = {12'd256, 12'd32, 12'd256},
    parameter [23:0] UP_MAX_HDR = {8'd64, 8'd64, 8'd64},
    parameter [35:0] UP_MAX_DATA = {12'd512, 12'd64, 12'd512},
    parameter [23:0] DS_RSV_HDR = {8'd16, 8'd16, 8'd16},
    parameter [35:0] DS_RSV_DATA = {12'd128, 12'd16, 12'd128},
    parameter [23:0] DS_MAX_HDR = {8'd32, 8'd32, 8'd32},
    parameter [35:0] DS_MAX_DATA = {12'd256, 12'd32, 12'd256},
    parameter integer POOL_CELLS = 2848,
    parameter integer UPD_HDR_TH = 8,
    parameter integer UPD_DATA_TH = 64,
    parameter integer UPD_TIMER = 64,
    parameter integer NL = NUM_SLOTS + 2
) (
    clk,
    rst_n,
    dll_cred_fc_valid,
    dll_cred_fc_init,
    dll_cred_fc_cls,
    dll_cred_fc_hdr,
    dll_cred_fc_data,
    dll_cred_dl_active,
    dll_cred_rx_start,
    dll_cred_rx_drained,
    egr_cred_take_valid,
    egr_cred_take_cls,
    egr_cred_take_data,
    egr_cred_give_valid,
    egr_cred_give_cls,
    egr_cred_give_hdr,
    egr_cred_give_data,
    cred_egr_hdr_ok,
    cred_egr_hdr_avail,
    cred_egr_data_avail,
    voq_cred_ret_valid,
    voq_cred_ret_cls,
    voq_cred_ret_data,
    ing_cred_rx_valid,
    ing_cred_rx_cls,
    ing_cred_rx_data,
    ing_cred_ret_valid,
    ing_cred_ret_cls,
    ing_cred_ret_data,
    ing_cred_ret_held,
    ing_cred_idle,
    sb_cred_used,
    sb_cred_pool_free,
    cred_dll_adv_hdr,
    cred_dll_adv_data,
    cred_dll_upd_req,
    cred_ing_lim_valid,
    cred_ing_lim_hdr,
    cred_ing_lim_data,
    cred_ing_inf_hdr,
    cred_ing_inf_data,
    cred_ing_rx_clr
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "cs_params.vh"
  `include "cs_sbuf.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // link partner credits
  input wire [NL-1:0] dll_cred_fc_valid;
  input wire [NL-1:0] dll_cred_fc_init;
  input wire [CS_CLS_W*NL-1:0] dll_cred_fc_cls;
  input wire [CS_FC_HDR_W*NL-1:0] dll_cred_fc_hdr;
  input wire [CS_FC_DATA_W*NL-1:0] dll_cred_fc_data;
  input wire [NL-1:0] dll_cred_dl_active;
  input wire [NL-1:0] dll_cred_rx_start;
  input wire [NL-1:0] dll_cred_rx_drained;
  input wire [NL-1:0] egr_cred_take_valid;
  input wire [CS_CLS_W*NL-1:0] egr_cred_take_cls;
  input wire [CS_FC_DATA_W*NL-1:0] egr_cred_take_data;
  input wire [NL-1:0] egr_cred_give_valid;
  input wire [CS_CLS_W*NL-1:0] egr_cred_give_cls;
  input wire [CS_FC_HDR_W*NL-1:0] egr_cred_give_hdr;
  input wire [CS_FC_DATA_W*NL-1:0] egr_cred_give_data;
  output wire [CS_NUM_CLS*NL-1:0] cred_egr_hdr_ok;
  output wire [CS_NUM_CLS*CS_FC_HDR_W*NL-1:0] cred_egr_hdr_avail;
  output wire [CS_NUM_CLS*CS_FC_DATA_W*NL-1:0] cred_egr_data_avail;

  // local credits
  input wire [NL-1:0] voq_cred_ret_valid;
  input wire [CS_CLS_W*NL-1:0] voq_cred_ret_cls;
  input wire [CS_DCRED_W*NL-1:0] voq_cred_ret_data;
  input wire [NL-1:0] ing_cred_rx_valid;
  input wire [CS_CLS_W*NL-1:0] ing_cred_rx_cls;
  input wire [CS_DCRED_W*NL-1:0] ing_cred_rx_data;
  input wire [NL-1:0] ing_cred_ret_valid;
  input wire [CS_CLS_W*NL-1:0] ing_cred_ret_cls;
  input wire [CS_FC_DATA_W*NL-1:0] ing_cred_ret_data;
  input wire [NL-1:0] ing_cred_ret_held;
  input wire [NL-1:0] ing_cred_idle;
  input wire [CS_NUM_CLS*CS_SB_CNT_W*NL-1:0] sb_cred_used;
  input wire [CS_SB_CNT_W-1:0] sb_cred_pool_free;
  output wire [CS_NUM_CLS*CS_FC_HDR_W*NL-1:0] cred_dll_adv_hdr;
  output wire [CS_NUM_CLS*CS_FC_DATA_W*NL-1:0] cred_dll_adv_data;
  output wire [CS_NUM_CLS*NL-1:0] cred_dll_upd_req;
  output wire [NL-1:0] cred_ing_lim_valid;
  output wire [CS_NUM_CLS*CS_FC_HDR_W*NL-1:0] cred_ing_lim_hdr;
  output wire [CS_NUM_CLS*CS_FC_DATA_W*NL-1:0] cred_ing_lim_data;
  output wire [CS_NUM_CLS*NL-1:0] cred_ing_inf_hdr;
  output wire [CS_NUM_CLS*NL-1:0] cred_ing_inf_data;
  output wire [NL-1:0] cred_ing_rx_clr;

  localparam integer NQ = NL * CS_NUM_CLS;
  localparam integer QW = $clog2(NQ);
  localparam [QW-1:0] LAST_Q = NQ[QW-1:0] - 1'b1;

  wire [CS_SB_CNT_W*NQ-1:0] credit_lend_need;
  wire [CS_SB_CNT_W*NQ-1:0] credit_lend_back;
  reg  [            NQ-1:0] credit_lend_grant;

  genvar p;
  generate
    for (p = 0; p < NL; p = p + 1) begin : g_port
      localparam IS_UP = (p < CS_NUM_UP);

      cs_credit_link u_link (
          .clk(clk),
          .rst_n(rst_n),
          .dll_cred_fc_valid(dll_cred_fc_valid[p]),
          .dll_cred_fc_init(dll_cred_fc_init[p]),
          .dll_cred_fc_cls(dll_cred_fc_cls[CS_CLS_W*p+:CS_CLS_W]),
          .dll_cred_fc_hdr(dll_cred_fc_hdr[CS_FC_HDR_W*p+:CS_FC_HDR_W]),
          .dll_cred_fc_data(dll_cred_fc_data[CS_FC_DATA_W*p+:CS_FC_DATA_W]),
          .dll_cred_dl_active(dll_cred_dl_active[p]),
          .egr_cred_take_valid(egr_cred_take_valid[p]),
          .egr_cred_take_cls(egr_cred_take_cls[CS_CLS_W*p+:CS_CLS_W]),
          .egr_cred_take_data(egr_cred_take_data[CS_FC_DATA_W*p+:CS_FC_DATA_W]),
          .egr_cred_give_valid(egr_cred_give_valid[p]),
          .egr_cred_give_cls(egr_cred_give_cls[CS_CLS_W*p+:CS_CLS_W]),
          .egr_cred_give_hdr(egr_cred_give_hdr[CS_FC_HDR_W*p+:CS_FC_HDR_W]),
          .egr_cred_give_data(egr_cred_give_data[CS_FC_DATA_W*p+:CS_FC_DATA_W]),
          .cred_egr_hdr_ok(cred_egr_hdr_ok[CS_NUM_CLS*p+:CS_NUM_CLS]),
          .cred_egr_hdr_avail(cred_egr_hdr_avail[CS_NUM_CLS*CS_FC_HDR_W*p+:CS_NUM_CLS*CS_FC_HDR_W]),
          .cred_egr_data_avail(cred_egr_data_avail[CS_NUM_CLS*CS_FC_DATA_W*p+:CS_NUM_CLS*CS_FC_DATA_W])
      );

      cs_credit_local #(
          .RSV_HDR    (IS_UP ? UP_RSV_HDR : DS_RSV_HDR),
          .RSV_DATA   (IS_UP ? UP_RSV_DATA : DS_RSV_DATA),
          .MAX_HDR    (IS_UP ? UP_MAX_HDR : DS_MAX_HDR),
          .MAX_DATA   (IS_UP ? UP_MAX_DATA : DS_MAX_DATA),
          .UPD_HDR_TH (UPD_HDR_TH),
          .UPD_DATA_TH(UPD_DATA_TH),
          .UPD_TIMER  (UPD_TIMER)
      ) u_local (
          .clk(clk),
          .rst_n(rst_n),
          .dll_cred_dl_active(dll_cred_dl_active[p]),
          .dll_cred_rx_start(dll_cred_rx_start[p]),
          .dll_cred_rx_drained(dll_cred_rx_drained[p]),
          .voq_cred_ret_valid(voq_cred_ret_valid[p]),
          .voq_cred_ret_cls(voq_cred_ret_cls[CS_CLS_W*p+:CS_CLS_W]),
          .voq_cred_ret_data(voq_cred_ret_data[CS_DCRED_W*p+:CS_DCRED_W]),
          .ing_cred_rx_valid(ing_cred_rx_valid[p]),
          .ing_cred_rx_cls(ing_cred_rx_cls[CS_CLS_W*p+:CS_CLS_W]),
          .ing_cred_rx_data(ing_cred_rx_data[CS_DCRED_W*p+:CS_DCRED_W]),
          .ing_cred_ret_valid(ing_cred_ret_valid[p]),
          .ing_cred_ret_cls(ing_cred_ret_cls[CS_CLS_W*p+:CS_CLS_W]),
          .ing_cred_ret_data(ing_cred_ret_data[CS_FC_DATA_W*p+:CS_FC_DATA_W]),
          .ing_cred_ret_held(ing_cred_ret_held[p]),
          .ing_cred_idle(ing_cred_idle[p]),
          .local_used(sb_cred_used[CS_NUM_CLS*CS_SB_CNT_W*p+:CS_NUM_CLS*CS_SB_CNT_W]),
          .local_lend_grant(credit_lend_grant[CS_NUM_CLS*p+:CS_NUM_CLS]),
          .local_lend_need(credit_lend_need[CS_NUM_CLS*CS_SB_CNT_W*p+:CS_NUM_CLS*CS_SB_CNT_W]),
          .local_lend_back(credit_lend_back[CS_NUM_CLS*CS_SB_CNT_W*p+:CS_NUM_CLS*CS_SB_CNT_W]),
          .cred_dll_adv_hdr(cred_dll_adv_hdr[CS_NUM_CLS*CS_FC_HDR_W*p+:CS_NUM_CLS*CS_FC_HDR_W]),
          .cred_dll_adv_data(cred_dll_adv_data[CS_NUM_CLS*CS_FC_DATA_W*p+:CS_NUM_CLS*CS_FC_DATA_W]),
          .cred_dll_upd_req(cred_dll_upd_req[CS_NUM_CLS*p+:CS_NUM_CLS])
      );
    end
  endgenerate

  // local limits are always finite, and restart while the link is down
  assign cred_ing_lim_valid = dll_cred_dl_active;
  assign cred_ing_lim_hdr = cred_dll_adv_hdr;
  assign cred_ing_lim_data = cred_dll_adv_data;
  assign cred_ing_inf_hdr = {3 * NL{1'b0}};
  assign cred_ing_inf_data = {3 * NL{1'b0}};
  assign cred_ing_rx_clr = ~dll_cred_dl_active;

  // pool lending, one queue per cycle in turn
  localparam [CS_SB_CNT_W-1:0] POOL_CNT = POOL_CELLS[CS_SB_CNT_W-1:0];

  reg [QW-1:0] credit_scan_q;
  reg [QW-1:0] credit_scan_p1;
  reg [CS_SB_CNT_W-1:0] credit_need_p1;
  reg [CS_SB_CNT_W-1:0] credit_lent_total_q;
  reg [CS_SB_CNT_W-1:0] credit_back_p1;
  reg [CS_SB_CNT_W-1:0] credit_back_sum;
  integer q;

  wire [CS_SB_CNT_W-1:0] credit_room = POOL_CNT - credit_lent_total_q;
  wire credit_lend_ok = (credit_need_p1 != {CS_SB_CNT_W{1'b0}}) && (credit_need_p1 <= credit_room) &&
      (credit_need_p1 <= sb_cred_pool_free);

  // repaid loans reach the total one cycle late, which only delays new loans
  always @(*) begin
    credit_back_sum = {CS_SB_CNT_W{1'b0}};
    for (q = 0; q < NQ; q = q + 1)
    credit_back_sum = credit_back_sum + credit_lend_back[CS_SB_CNT_W*q+:CS_SB_CNT_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_scan_q <= {QW{1'b0}};
      credit_scan_p1 <= {QW{1'b0}};
      credit_need_p1 <= {CS_SB_CNT_W{1'b0}};
      credit_lent_total_q <= {CS_SB_CNT_W{1'b0}};
      credit_back_p1 <= {CS_SB_CNT_W{1'b0}};
    end else begin
      credit_scan_q <= (credit_scan_q == LAST_Q) ? {QW{1'b0}} : credit_scan_q + 1'b1;
      credit_scan_p1 <= credit_scan_q;
      credit_need_p1 <= credit_lend_ok ? {CS_SB_CNT_W{1'b0}} : credit_lend_need[CS_SB_CNT_W*credit_scan_q+:CS_SB_CNT_W];
      credit_back_p1 <= credit_back_sum;
      credit_lent_total_q <= credit_lent_total_q + (credit_lend_ok ? credit_need_p1 : {CS_SB_CNT_W{1'b0}}) - credit_back_p1;
    end
  end

  always @(*) begin
    credit_lend_grant = {NQ{1'b0}};
    credit_lend_grant[credit_scan_p1] = credit_lend_ok;
  end

endmodule
