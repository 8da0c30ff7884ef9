module cs_credit_local #(
    parameter [23:0] RSV_HDR = {8'd32, 8'd32, 8'd32},
    parameter [35:0] RSV_DATA = {12'd256, 12'd32, 12'd256},
    parameter [23:0] MAX_HDR = {8'd64, 8'd64, 8'd64},
    parameter [35:0] MAX_DATA = {12'd512, 12'd64, 12'd512},
    parameter integer UPD_HDR_TH = 8,
    parameter integer UPD_DATA_TH = 64,
    parameter integer UPD_TIMER = 64,
    parameter integer STARVE_DATA = 32
) (
    clk,
    rst_n,
    dll_cred_dl_active,
    dll_cred_rx_start,
    dll_cred_rx_drained,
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
    local_used,
    local_lend_grant,
    local_lend_need,
    local_lend_back,
    cred_dll_adv_hdr,
    cred_dll_adv_data,
    cred_dll_upd_req
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, few used here
  `include "cs_params.vh"
  `include "cs_sbuf.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire dll_cred_dl_active;
  input wire dll_cred_rx_start;
  input wire dll_cred_rx_drained;
  input wire voq_cred_ret_valid;
  input wire [CS_CLS_W-1:0] voq_cred_ret_cls;
  input wire [CS_DCRED_W-1:0] voq_cred_ret_data;
  input wire ing_cred_rx_valid;
  input wire [CS_CLS_W-1:0] ing_cred_rx_cls;
  input wire [CS_DCRED_W-1:0] ing_cred_rx_data;
  input wire ing_cred_ret_valid;
  input wire [CS_CLS_W-1:0] ing_cred_ret_cls;
  input wire [CS_FC_DATA_W-1:0] ing_cred_ret_data;
  // the returned credits were reported kept before
  input wire ing_cred_ret_held;
  input wire ing_cred_idle;
  input wire [CS_NUM_CLS*CS_SB_CNT_W-1:0] local_used;
  input wire [CS_NUM_CLS-1:0] local_lend_grant;
  output wire [CS_NUM_CLS*CS_SB_CNT_W-1:0] local_lend_need;
  output reg [CS_NUM_CLS*CS_SB_CNT_W-1:0] local_lend_back;
  output wire [CS_NUM_CLS*CS_FC_HDR_W-1:0] cred_dll_adv_hdr;
  output wire [CS_NUM_CLS*CS_FC_DATA_W-1:0] cred_dll_adv_data;
  output wire [CS_NUM_CLS-1:0] cred_dll_upd_req;

  localparam integer HW = CS_FC_HDR_W;
  localparam integer DW = CS_FC_DATA_W;
  localparam integer TW = 8;
  localparam integer SUM_W = DW + 2;
  localparam integer IDLE_W = 2;
  localparam [HW-1:0] UPD_HDR_LIM = UPD_HDR_TH[HW-1:0];
  localparam [DW-1:0] UPD_DATA_LIM = UPD_DATA_TH[DW-1:0];
  localparam [TW-1:0] UPD_TIME_LIM = UPD_TIMER[TW-1:0];
  localparam [DW-1:0] STARVE_LIM = STARVE_DATA[DW-1:0];

  // cells that h header and d data credits can fill
  function automatic [DW-1:0] cells_bound;
    input [HW-1:0] hdr;
    input [DW-1:0] data;
    reg [SUM_W-1:0] hdr_wide;
    /* verilator lint_off UNUSEDSIGNAL */  // low bits dropped by the divide by four
    reg [SUM_W-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [DW-1:0] quarter;
    begin
      hdr_wide = {{(SUM_W - HW) {1'b0}}, hdr};
      sum = {2'b00, data} + (hdr_wide << 1) + hdr_wide + {{(SUM_W - 2) {1'b0}}, 2'd3};
      quarter = sum[SUM_W-1:2];
      cells_bound = (quarter < data) ? quarter : data;
    end
  endfunction

  reg [HW*CS_NUM_CLS-1:0] local_adv_hdr_q;
  reg [DW*CS_NUM_CLS-1:0] local_adv_data_q;
  reg [HW*CS_NUM_CLS-1:0] local_held_hdr_q;
  reg [DW*CS_NUM_CLS-1:0] local_held_data_q;
  reg [HW*CS_NUM_CLS-1:0] local_pend_hdr_q;
  reg [DW*CS_NUM_CLS-1:0] local_pend_data_q;
  reg [TW*CS_NUM_CLS-1:0] local_timer_q;
  reg [   CS_NUM_CLS-1:0] local_lent_q;
  reg [HW*CS_NUM_CLS-1:0] local_owe_hdr_q;
  reg [DW*CS_NUM_CLS-1:0] local_owe_data_q;
  reg [   CS_NUM_CLS-1:0] local_upd_q;
  reg [CS_SB_CNT_W*CS_NUM_CLS-1:0] local_loan_cells_q;
  reg [IDLE_W-1:0] local_idle_q;

  // The ingress reports a TLP it has taken two cycles after it lets it go, so
  // it must have been idle for three cycles before every report is in. Only
  // then is the count of open received TLPs known to be exact.
  wire local_settled = ing_cred_idle && (&local_idle_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) local_idle_q <= {IDLE_W{1'b0}};
    else local_idle_q <= {local_idle_q[IDLE_W-2:0], ing_cred_idle};
  end

  // Received TLPs that the ingress has taken and not yet reported are
  // counted apart from injected completions. A TLP the ingress ends without
  // a report (a nullified one) leaves the count high until the ingress is
  // settled, and a full count holds until then, so the count is never low.
  localparam integer OPEN_W = 5;
  localparam [OPEN_W-1:0] OPEN_NONE = {OPEN_W{1'b0}};
  localparam [OPEN_W-1:0] OPEN_FULL = {OPEN_W{1'b1}};

  reg [OPEN_W-1:0] local_rx_open_q;
  wire local_rx_report = ing_cred_rx_valid || ing_cred_ret_valid;
  wire [OPEN_W-1:0] local_rx_start_cnt = {{(OPEN_W - 1) {1'b0}}, dll_cred_rx_start};
  wire [OPEN_W-1:0] local_rx_report_cnt = {
    {(OPEN_W - 1) {1'b0}}, local_rx_report && (local_rx_open_q != OPEN_NONE)
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) local_rx_open_q <= OPEN_NONE;
    else if (local_settled) local_rx_open_q <= local_rx_start_cnt;
    else if (local_rx_open_q != OPEN_FULL)
      local_rx_open_q <= local_rx_open_q + local_rx_start_cnt - local_rx_report_cnt;
  end

  // no received TLP is left in the data link layer or the ingress
  wire local_rx_quiet = dll_cred_rx_drained && (local_rx_open_q == OPEN_NONE);

  genvar c;
  generate
    for (c = 0; c < CS_NUM_CLS; c = c + 1) begin : g_cls
      localparam [HW-1:0] RH = RSV_HDR[HW*c+:HW];
      localparam [DW-1:0] RD = RSV_DATA[DW*c+:DW];
      localparam [HW-1:0] MH = MAX_HDR[HW*c+:HW];
      localparam [DW-1:0] MD = MAX_DATA[DW*c+:DW];
      localparam [DW-1:0] LEND_CELLS = cells_bound(MH, MD) - cells_bound(RH, RD);

      localparam [DW-1:0] RSV_CELLS = cells_bound(RH, RD);
      localparam [HW-1:0] LEND_HDR = MH - RH;
      localparam [DW-1:0] LEND_DATA = MD - RD;
      localparam [CS_SB_CNT_W-1:0] LOAN = {{(CS_SB_CNT_W - DW) {1'b0}}, LEND_CELLS};
      localparam [CS_SB_CNT_W-1:0] DEMAND = {{(CS_SB_CNT_W - DW + 1) {1'b0}}, RSV_CELLS[DW-1:1]};

      wire [HW-1:0] held_hdr = local_held_hdr_q[HW*c+:HW];
      wire [DW-1:0] held_data = local_held_data_q[DW*c+:DW];
      wire [HW-1:0] pend_hdr = local_pend_hdr_q[HW*c+:HW];
      wire [DW-1:0] pend_data = local_pend_data_q[DW*c+:DW];
      wire [TW-1:0] timer = local_timer_q[TW*c+:TW];
      wire [HW-1:0] owe_hdr = local_owe_hdr_q[HW*c+:HW];
      wire [DW-1:0] owe_data = local_owe_data_q[DW*c+:DW];
      wire [CS_SB_CNT_W-1:0] used = local_used[CS_SB_CNT_W*c+:CS_SB_CNT_W];

      // space the partner was given, less what it has repaid of a loan
      wire [HW-1:0] target_hdr = RH + owe_hdr;
      wire [DW-1:0] target_data = RD + owe_data;

      wire ret_hit = voq_cred_ret_valid && (voq_cred_ret_cls == c);
      wire rx_hit = ing_cred_rx_valid && (ing_cred_rx_cls == c);
      wire drop_hit = ing_cred_ret_valid && (ing_cred_ret_cls == c);
      wire lend_hit = local_lend_grant[c] && !local_lent_q[c];

      // Credits coming back repay a loan before they reach the partner. The
      // loan is owed from the cycle it is granted, so the extra credits are
      // a burst that the borrower gives back as its cells are freed, and
      // advertised credits are never taken back.
      // Freed credits are summed and registered first, and then repay a loan
      // or reach the partner. Both happen a cycle later, together, so the
      // partner never sees a credit that the held count still includes.
      wire [HW-1:0] back_in_hdr_now = {{(HW - 1) {1'b0}}, ret_hit} + {{(HW - 1) {1'b0}}, drop_hit};
      wire [DW-1:0] back_in_data_now = (ret_hit ? {6'd0, voq_cred_ret_data} : {DW{1'b0}}) +
          (drop_hit ? ing_cred_ret_data : {DW{1'b0}});
      reg [HW-1:0] back_in_hdr;
      reg [DW-1:0] back_in_data;
      reg ret_hit_p1;
      reg [DW-1:0] ret_data_p1;
      reg rel_hit_p1;
      reg [DW-1:0] rel_data_p1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          back_in_hdr  <= {HW{1'b0}};
          back_in_data <= {DW{1'b0}};
          ret_hit_p1   <= 1'b0;
          ret_data_p1  <= {DW{1'b0}};
          rel_hit_p1   <= 1'b0;
          rel_data_p1  <= {DW{1'b0}};
        end else begin
          back_in_hdr  <= back_in_hdr_now;
          back_in_data <= back_in_data_now;
          ret_hit_p1   <= ret_hit;
          ret_data_p1  <= ret_hit ? {6'd0, voq_cred_ret_data} : {DW{1'b0}};
          rel_hit_p1   <= drop_hit && ing_cred_ret_held;
          rel_data_p1  <= (drop_hit && ing_cred_ret_held) ? ing_cred_ret_data : {DW{1'b0}};
        end
      end

      wire [HW-1:0] pay_hdr = back_in_hdr < owe_hdr ? back_in_hdr : owe_hdr;
      wire [DW-1:0] pay_data = back_in_data < owe_data ? back_in_data : owe_data;
      wire [HW-1:0] owe_hdr_d = lend_hit ? MH - RH : owe_hdr - pay_hdr;
      wire [DW-1:0] owe_data_d = lend_hit ? MD - RD : owe_data - pay_data;

      // credits handed back to the partner this cycle
      wire [HW-1:0] free_hdr = back_in_hdr - pay_hdr;
      wire [DW-1:0] free_data = back_in_data - pay_data;
      wire [HW-1:0] keep_hdr = {{(HW - 1) {1'b0}}, rx_hit};
      wire [DW-1:0] keep_data = rx_hit ? {6'd0, ing_cred_rx_data} : {DW{1'b0}};
      // a parked TLP that the ingress drops leaves the held count like a commit
      wire [HW-1:0] back_hdr = {{(HW - 1) {1'b0}}, ret_hit_p1} + {{(HW - 1) {1'b0}}, rel_hit_p1};
      wire [DW-1:0] back_data = ret_data_p1 + rel_data_p1;
      wire [HW-1:0] held_less_hdr = held_hdr - back_hdr;
      wire [DW-1:0] held_less_data = held_data - back_data;
      wire [HW-1:0] held_hdr_d = held_less_hdr + keep_hdr;
      wire [DW-1:0] held_data_d = held_less_data + keep_data;

      // A loan ends when it is repaid, or while the link is down once the
      // cells held fit the reservation, because nothing is advertised then.
      // While the link is down the debt is still repaid by freed credits, and
      // the limit restarts at the reservation plus what is still owed.
      // The loan is kept while a received TLP can still be reported, so a TLP
      // from the receive drain is counted against the loan, and injected
      // completions do not hold it. Both are formed from registers, and a TLP
      // received in the cycle holds the loan for one more cycle, to keep the
      // late receive out of the choice of the limit.
      wire repaid_up = back_in_hdr >= owe_hdr && back_in_data >= owe_data;
      wire repaid_down = held_hdr <= RH && held_data <= RD && !rx_hit && local_rx_quiet;
      wire repaid = local_lent_q[c] && !lend_hit && (repaid_up || (!dll_cred_dl_active && repaid_down));
      wire lent_d = lend_hit || (local_lent_q[c] && !repaid);

      // Limits while the link is down, with the received TLP of this cycle
      // taken off last because it arrives late.
      // The pool grant arrives late as well, so every limit is formed with
      // and without it and the grant picks one at the end.
      wire [HW-1:0] down_lend_hdr = (MH - held_less_hdr) - keep_hdr;
      wire [DW-1:0] down_lend_data = (MD - held_less_data) - keep_data;
      wire [HW-1:0] down_owed_hdr = (target_hdr - pay_hdr - held_less_hdr) - keep_hdr;
      wire [DW-1:0] down_owed_data = (target_data - pay_data - held_less_data) - keep_data;
      wire [HW-1:0] down_rsv_hdr = (RH - held_less_hdr) - keep_hdr;
      wire [DW-1:0] down_rsv_data = (RD - held_less_data) - keep_data;
      wire still_lent = local_lent_q[c] && !repaid;
      wire [HW-1:0] up_hdr = local_adv_hdr_q[HW*c+:HW] + free_hdr;
      wire [DW-1:0] up_data = local_adv_data_q[DW*c+:DW] + free_data;

      // Cells of the loan that the debt no longer needs go back to the pool
      // a cycle after each repayment, so a slow or contained partner keeps
      // only the space for the credits it still holds.
      wire [CS_SB_CNT_W-1:0] loan_cells = local_loan_cells_q[CS_SB_CNT_W*c+:CS_SB_CNT_W];
      wire [DW-1:0] owed_cells = cells_bound(target_hdr, target_data) - RSV_CELLS;
      wire [CS_SB_CNT_W-1:0] need_cells = local_lent_q[c] ?
          {{(CS_SB_CNT_W - 12) {1'b0}}, owed_cells} : {CS_SB_CNT_W{1'b0}};

      // what the partner believes it still has
      wire [HW-1:0] view_hdr = target_hdr - held_hdr - pend_hdr;
      wire [DW-1:0] view_data = target_data - held_data - pend_data;
      wire starved = ((view_hdr == {HW{1'b0}}) && (pend_hdr != {HW{1'b0}})) ||
          ((view_data < STARVE_LIM) && (pend_data != {DW{1'b0}}));
      wire pending = (pend_hdr != {HW{1'b0}}) || (pend_data != {DW{1'b0}});
      wire upd_now = dll_cred_dl_active && !local_upd_q[c] && pending &&
          (starved || (pend_hdr >= UPD_HDR_LIM) || (pend_data >= UPD_DATA_LIM) || (timer >= UPD_TIME_LIM));
      wire [HW-1:0] pend_base_hdr = (upd_now ? {HW{1'b0}} : pend_hdr) + free_hdr;
      wire [DW-1:0] pend_base_data = (upd_now ? {DW{1'b0}} : pend_data) + free_data;

      // only a queue that fills half its reservation borrows
      assign local_lend_need[CS_SB_CNT_W*c+:CS_SB_CNT_W] =
          (local_lent_q[c] || !dll_cred_dl_active || used < DEMAND) ? {CS_SB_CNT_W{1'b0}} : LOAN;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          local_held_hdr_q[HW*c+:HW]                     <= {HW{1'b0}};
          local_held_data_q[DW*c+:DW]                    <= {DW{1'b0}};
          local_lent_q[c]                                <= 1'b0;
          local_owe_hdr_q[HW*c+:HW]                      <= {HW{1'b0}};
          local_owe_data_q[DW*c+:DW]                     <= {DW{1'b0}};
          local_lend_back[CS_SB_CNT_W*c+:CS_SB_CNT_W]    <= {CS_SB_CNT_W{1'b0}};
          local_loan_cells_q[CS_SB_CNT_W*c+:CS_SB_CNT_W] <= {CS_SB_CNT_W{1'b0}};
        end else begin
          local_held_hdr_q[HW*c+:HW] <= held_hdr_d;
          local_held_data_q[DW*c+:DW] <= held_data_d;
          local_lent_q[c] <= lent_d;
          local_owe_hdr_q[HW*c+:HW] <= lent_d ? owe_hdr_d : {HW{1'b0}};
          local_owe_data_q[DW*c+:DW] <= lent_d ? owe_data_d : {DW{1'b0}};
          local_lend_back[CS_SB_CNT_W*c+:CS_SB_CNT_W] <= lend_hit ? {CS_SB_CNT_W{1'b0}} :
              loan_cells - need_cells;
          local_loan_cells_q[CS_SB_CNT_W*c+:CS_SB_CNT_W] <= lend_hit ? LOAN : need_cells;
        end
      end

      // the limit restarts at the space still given while the link is down,
      // so the initfc values leave room for what the ingress still holds
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          local_adv_hdr_q[HW*c+:HW]  <= RH;
          local_adv_data_q[DW*c+:DW] <= RD;
        end else if (!dll_cred_dl_active) begin
          local_adv_hdr_q[HW*c+:HW] <= lend_hit ? down_lend_hdr : still_lent ? down_owed_hdr : down_rsv_hdr;
          local_adv_data_q[DW*c+:DW] <= lend_hit ? down_lend_data :
              still_lent ? down_owed_data : down_rsv_data;
        end else begin
          local_adv_hdr_q[HW*c+:HW]  <= lend_hit ? up_hdr + LEND_HDR : up_hdr;
          local_adv_data_q[DW*c+:DW] <= lend_hit ? up_data + LEND_DATA : up_data;
        end
      end

      // updatefc requests
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          local_pend_hdr_q[HW*c+:HW] <= {HW{1'b0}};
          local_pend_data_q[DW*c+:DW] <= {DW{1'b0}};
          local_timer_q[TW*c+:TW] <= {TW{1'b0}};
          local_upd_q[c] <= 1'b0;
        end else if (!dll_cred_dl_active) begin
          local_pend_hdr_q[HW*c+:HW] <= {HW{1'b0}};
          local_pend_data_q[DW*c+:DW] <= {DW{1'b0}};
          local_timer_q[TW*c+:TW] <= {TW{1'b0}};
          local_upd_q[c] <= 1'b0;
        end else begin
          local_upd_q[c] <= upd_now;
          local_pend_hdr_q[HW*c+:HW] <= lend_hit ? pend_base_hdr + LEND_HDR : pend_base_hdr;
          local_pend_data_q[DW*c+:DW] <= lend_hit ? pend_base_data + LEND_DATA : pend_base_data;
          if (upd_now || !pending) local_timer_q[TW*c+:TW] <= {TW{1'b0}};
          else if (timer != {TW{1'b1}}) local_timer_q[TW*c+:TW] <= timer + 1'b1;
        end
      end
    end
  endgenerate

  assign cred_dll_adv_hdr  = local_adv_hdr_q;
  assign cred_dll_adv_data = local_adv_data_q;
  assign cred_dll_upd_req  = local_upd_q;

endmodule
