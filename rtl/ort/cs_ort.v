module cs_ort #(
    parameter integer NUM_SLOTS = 8
) (
    clk,
    rst_n,
    ort_egr_rsv_ok,
    ort_egr_rsv_idx,
    ort_egr_rsv_next,
    ort_egr_rsv_avail,
    egr_ort_rsv_valid,
    egr_ort_key_valid,
    egr_ort_key_idx,
    egr_ort_key_hdr,
    egr_ort_free_valid,
    egr_ort_free_idx,
    ing_ort_lk_valid,
    ing_ort_lk_hdr,
    ing_ort_lk_tbl,
    ing_ort_lk_upalso,
    ing_ort_lk_retry,
    ing_ort_lk_final,
    ing_ort_park_room,
    ort_ing_lk_done,
    ort_ing_lk_hit,
    ort_ing_lk_wait,
    ort_ing_lk_park,
    ort_ing_lk_path,
    ort_ing_lk_moved,
    ort_ing_lk_tbl,
    ort_ing_lk_idx,
    ort_ing_lk_last,
    ort_ing_cl_void,
    ort_ing_reuse_valid,
    ort_ing_reuse_key,
    ing_ort_cl_valid,
    ing_ort_cl_tbl,
    ing_ort_cl_idx,
    ing_ort_cl_good,
    ing_ort_ln_valid,
    ing_ort_ln_taken,
    ing_ort_ln_cls,
    ing_ort_ln_idx,
    ing_ort_ln_hdr,
    ing_ort_ln_bad,
    ing_ort_ln_bad_idx,
    xb_ort_commit_valid,
    xb_ort_commit_idx,
    cfg_ort_sec_bus,
    cfg_ort_sub_bus,
    ort_stale_count,
    fo_ort_walk_en,
    fo_ort_walk_path,
    fo_ort_walk_ready,
    ort_fo_walk_valid,
    ort_fo_walk_idx,
    ort_fo_walk_hdr,
    ort_fo_walk_kind,
    ort_fo_walk_bad,
    ort_fo_walk_rem,
    ort_fo_walk_idle,
    fo_ort_rw_valid,
    fo_ort_rw_idx,
    fo_ort_rw_path,
    dll_ort_active,
    fo_ort_chk_idx,
    ort_fo_chk_live,
    ort_fo_chk_rem,
    ort_fo_path_count,
    fo_ort_cp_valid,
    fo_ort_cp_idx,
    egr_ort_qk_valid,
    egr_ort_qk_key,
    egr_ort_qk_new,
    egr_ort_qk_idx,
    ort_egr_qk_hold,
    cont_ort_walk_en,
    cont_ort_walk_ready,
    ort_cont_walk_valid,
    ort_cont_walk_idx,
    ort_cont_walk_hdr,
    ort_cont_walk_kind,
    ort_cont_walk_bad,
    ort_cont_walk_rem,
    ort_cont_walk_idle,
    ort_cont_empty,
    ort_cont_count,
    ort_err_sbe,
    ort_err_dbe
);

  /* verilator lint_off UNUSEDPARAM */  // shared include files, most fields unused here
  `include "cs_params.vh"
  `include "cs_tlp.vh"
  `include "cs_ort.vh"
  `include "cs_fover.vh"
  `include "cs_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NP = NUM_SLOTS + 2;
  localparam integer UPW = CS_ORT_UP_IDX_W;
  localparam integer DSW = CS_ORT_DS_IDX_W;
  localparam integer CHDR_W = 96;
  localparam integer TBL_W = 4;
  localparam integer BC_FIELD_W = 12;
  localparam integer STATUS_W = 3;
  localparam integer SLOT_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam integer PEND_D = CS_ORT_PEND_DEPTH;
  localparam integer PEND_CNT_W = $clog2(PEND_D) + 1;
  localparam integer UP_LK = 3;
  localparam integer LK_SHARED = 2;
  localparam integer FO_CHK = CS_FO_CHK_N;
  localparam integer NS = NUM_SLOTS + 3;
  localparam integer DIW = CS_DESC_IDX_W;

  input wire clk;
  input wire rst_n;
  // egress side, UP0, UP1, then the slots
  output wire [NP-1:0] ort_egr_rsv_ok;
  output wire [NP*UPW-1:0] ort_egr_rsv_idx;
  output wire [NP*UPW-1:0] ort_egr_rsv_next;
  output wire [NP*CS_ORT_OFFER_W-1:0] ort_egr_rsv_avail;
  input wire [NP-1:0] egr_ort_rsv_valid;
  input wire [NP-1:0] egr_ort_key_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // slot tables use the low index bits
  input wire [NP*UPW-1:0] egr_ort_key_idx;
  input wire [NP*CS_HDR_BITS-1:0] egr_ort_key_hdr;
  input wire [NP-1:0] egr_ort_free_valid;
  input wire [NP*UPW-1:0] egr_ort_free_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  // ingress side, UP0, UP1, then the slots
  input wire [NP-1:0] ing_ort_lk_valid;
  input wire [NP*CHDR_W-1:0] ing_ort_lk_hdr;
  /* verilator lint_off UNUSEDSIGNAL */  // the ingress port selects the table, the checker compares
  input wire [NP*TBL_W-1:0] ing_ort_lk_tbl;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NP-1:0] ing_ort_lk_upalso;
  // retries of TLPs parked at UP0 and UP1, lookups given up, and room for a
  // park
  input wire [CS_NUM_UP-1:0] ing_ort_lk_retry;
  input wire [CS_NUM_UP-1:0] ing_ort_lk_final;
  input wire [CS_NUM_UP-1:0] ing_ort_park_room;
  output reg [NP-1:0] ort_ing_lk_done;
  output reg [NP-1:0] ort_ing_lk_hit;
  output reg [NP-1:0] ort_ing_lk_wait;
  output reg [CS_NUM_UP-1:0] ort_ing_lk_park;
  // path of the entry an answer met, and whether it owes copies
  output reg [CS_NUM_UP-1:0] ort_ing_lk_path;
  output reg [CS_NUM_UP-1:0] ort_ing_lk_moved;
  output reg [NP*TBL_W-1:0] ort_ing_lk_tbl;
  output reg [NP*UPW-1:0] ort_ing_lk_idx;
  output reg [NP-1:0] ort_ing_lk_last;
  output wire [NP-1:0] ort_ing_cl_void;
  // keys checked at the upstream egresses, for the parts the ingresses hold
  output reg [CS_NUM_UP-1:0] ort_ing_reuse_valid;
  output reg [CS_NUM_UP*CS_KEY_W-1:0] ort_ing_reuse_key;
  input wire [NP-1:0] ing_ort_cl_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // kept from the answer, the checker compares
  input wire [NP*TBL_W-1:0] ing_ort_cl_tbl;
  input wire [NP*UPW-1:0] ing_ort_cl_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NP-1:0] ing_ort_cl_good;
  // completion links of the upstream ingresses, and the commits that free them
  input wire [CS_NUM_UP-1:0] ing_ort_ln_valid;
  input wire [CS_NUM_UP-1:0] ing_ort_ln_taken;
  input wire [CS_NUM_UP*CS_CLS_W-1:0] ing_ort_ln_cls;
  input wire [CS_NUM_UP*DIW-1:0] ing_ort_ln_idx;
  input wire [CS_NUM_UP*CHDR_W-1:0] ing_ort_ln_hdr;
  input wire [CS_NUM_UP-1:0] ing_ort_ln_bad;
  input wire [CS_NUM_UP*DIW-1:0] ing_ort_ln_bad_idx;
  input wire [CS_NUM_UP*NS-1:0] xb_ort_commit_valid;
  input wire [CS_NUM_UP*NS*DIW-1:0] xb_ort_commit_idx;
  // bus range below the upstream bridge, secondary to subordinate
  input wire [CS_BR_BUS_W-1:0] cfg_ort_sec_bus;
  input wire [CS_BR_BUS_W-1:0] cfg_ort_sub_bus;
  // stale completions, per ingress
  output wire [NP*CS_ORT_STALE_CNT_W-1:0] ort_stale_count;
  // failover walk over one path of the upstream table
  input wire fo_ort_walk_en;
  input wire fo_ort_walk_path;
  input wire fo_ort_walk_ready;
  output wire ort_fo_walk_valid;
  output wire [UPW-1:0] ort_fo_walk_idx;
  output wire [CS_HDR_BITS-1:0] ort_fo_walk_hdr;
  output wire [CS_ORT_KIND_W-1:0] ort_fo_walk_kind;
  output wire ort_fo_walk_bad;
  output wire [CS_BCNT_W-1:0] ort_fo_walk_rem;
  output wire ort_fo_walk_idle;
  input wire fo_ort_rw_valid;
  input wire [UPW-1:0] fo_ort_rw_idx;
  input wire fo_ort_rw_path;
  input wire [CS_NUM_UP-1:0] dll_ort_active;
  input wire [FO_CHK*UPW-1:0] fo_ort_chk_idx;
  output wire [FO_CHK-1:0] ort_fo_chk_live;
  output wire [FO_CHK*CS_BCNT_W-1:0] ort_fo_chk_rem;
  output wire [CS_NUM_UP*CS_ORT_CNT_W-1:0] ort_fo_path_count;
  // re-issued and written-off requests, and the keys they quarantine
  input wire fo_ort_cp_valid;
  input wire [UPW-1:0] fo_ort_cp_idx;
  input wire [NP-1:0] egr_ort_qk_valid;
  input wire [NP*CS_KEY_W-1:0] egr_ort_qk_key;
  input wire [NP-1:0] egr_ort_qk_new;
  /* verilator lint_off UNUSEDSIGNAL */  // slot tables use the low index bits
  input wire [NP*UPW-1:0] egr_ort_qk_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [NP-1:0] ort_egr_qk_hold;
  // containment walk over each slot table
  input wire [NUM_SLOTS-1:0] cont_ort_walk_en;
  input wire [NUM_SLOTS-1:0] cont_ort_walk_ready;
  output wire [NUM_SLOTS-1:0] ort_cont_walk_valid;
  output wire [NUM_SLOTS*DSW-1:0] ort_cont_walk_idx;
  output wire [NUM_SLOTS*CS_HDR_BITS-1:0] ort_cont_walk_hdr;
  output wire [NUM_SLOTS*CS_ORT_KIND_W-1:0] ort_cont_walk_kind;
  output wire [NUM_SLOTS-1:0] ort_cont_walk_bad;
  output wire [NUM_SLOTS*CS_BCNT_W-1:0] ort_cont_walk_rem;
  output wire [NUM_SLOTS-1:0] ort_cont_walk_idle;
  output wire [NUM_SLOTS-1:0] ort_cont_empty;
  output wire [NUM_SLOTS*CS_ORT_CNT_W-1:0] ort_cont_count;
  // row checks of the walks, the upstream table then the slot tables
  output wire [NUM_SLOTS:0] ort_err_sbe;
  output wire [NUM_SLOTS:0] ort_err_dbe;

  integer                          k;

  // compare stage registers
  reg     [                NP-1:0] lk_valid_p1;
  reg     [         NP*CHDR_W-1:0] lk_hdr_p1;
  reg     [                NP-1:0] lk_upalso_p1;
  reg     [         NUM_SLOTS-1:0] lk_shared_p1;
  reg     [            SLOT_W-1:0] lk_rr_q;
  reg     [         NUM_SLOTS-1:0] lk_shared_gnt;
  reg     [         NUM_SLOTS-1:0] lk_shared_req;
  reg                              lk_shared_any;
  reg                              lk_shared_next;
  reg     [            SLOT_W-1:0] lk_shared_first;
  reg     [            SLOT_W-1:0] lk_shared_above;

  // completion fields
  wire    [       NP*CS_KEY_W-1:0] lk_key;
  wire    [      NP*CS_BCNT_W-1:0] lk_bcnt;
  wire    [                NP-1:0] lk_any;
  wire    [                NP-1:0] lk_last;
  wire    [      NP*CS_BCNT_W-1:0] lk_next;

  // table results
  wire    [             UP_LK-1:0] up_hit;
  wire    [             UP_LK-1:0] up_ok;
  wire    [             UP_LK-1:0] up_locked;
  wire    [             UP_LK-1:0] up_taken;
  wire    [             UP_LK-1:0] up_quar;
  wire    [             UP_LK-1:0] up_copy;
  /* verilator lint_off UNUSEDSIGNAL */  // the shared port has no wait of this kind
  wire    [             UP_LK-1:0] up_above;
  wire    [             UP_LK-1:0] up_path;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [                   1:0] up_late;
  wire    [         UP_LK*UPW-1:0] up_idx;
  reg     [             UP_LK-1:0] up_grant;
  reg     [            CHDR_W-1:0] sh_hdr;
  reg     [          CS_KEY_W-1:0] sh_key_p1;
  reg     [         CS_BCNT_W-1:0] sh_bcnt_p1;
  reg                              sh_any_p1;
  reg                              sh_valid_p1;
  wire    [         NUM_SLOTS-1:0] ds_hit;
  wire    [         NUM_SLOTS-1:0] ds_ok;
  wire    [         NUM_SLOTS-1:0] ds_locked;
  /* verilator lint_off UNUSEDSIGNAL */  // one lookup port and no quarantine per slot table
  wire    [         NUM_SLOTS-1:0] ds_taken;
  wire    [         NUM_SLOTS-1:0] ds_quar;
  wire    [         NUM_SLOTS-1:0] ds_copy;
  wire    [         NUM_SLOTS-1:0] ds_above;
  wire    [         NUM_SLOTS-1:0] ds_path;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [     NUM_SLOTS*DSW-1:0] ds_idx;
  reg     [         NUM_SLOTS-1:0] ds_grant;

  // decisions
  reg     [                NP-1:0] dec_grant;
  reg     [                NP-1:0] dec_wait;
  reg     [            NP*UPW-1:0] dec_idx;
  reg     [                NP-1:0] dec_sec;
  wire    [                NP-1:0] dec_block;
  wire    [                NP-1:0] dec_stale;
  reg     [                NP-1:0] lk_wait_real_q;
  reg     [                NP-1:0] lk_wait_real_d_q;
  /* verilator lint_off UNUSEDSIGNAL */  // slot entries use the low bits
  wire    [            NP*UPW-1:0] cl_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  // pending updates, one queue per ingress
  wire    [                NP-1:0] pend_full;
  wire    [                NP-1:0] pend_empty;
  wire    [                NP-1:0] cl_valid;
  wire    [                NP-1:0] cl_good;
  wire    [                NP-1:0] cl_keep;
  wire    [      NP*CS_BCNT_W-1:0] cl_bcnt;
  wire    [                NP-1:0] cl_last;
  wire    [                NP-1:0] cl_sec;

  // holds of this ingress on the entry a lookup meets
  wire    [                NP-1:0] own_hold;
  wire    [                NP-1:0] own_pass;

  // parts of the key still queued behind the other upstream ingress
  wire    [         CS_NUM_UP-1:0] up_behind;

  // later parts of redirected peer reads waiting for the earlier ones
  reg     [       CS_BR_BUS_W-1:0] usp_sec_q;
  reg     [       CS_BR_BUS_W-1:0] usp_sub_q;
  reg     [         CS_NUM_UP-1:0] lk_peer_p1;
  reg     [         CS_NUM_UP-1:0] xw_cand;
  reg     [         CS_NUM_UP-1:0] xw_wait;
  reg     [         CS_NUM_UP-1:0] xw_park;
  reg     [         CS_NUM_UP-1:0] xw_park_new;
  reg     [         CS_NUM_UP-1:0] lk_retry_p1;
  reg     [         CS_NUM_UP-1:0] lk_look_p1;
  reg     [         CS_NUM_UP-1:0] park_given_q;
  reg     [         CS_NUM_UP-1:0] xw_seen_q;
  reg     [         CS_NUM_UP-1:0] xw_end_q;
  reg     [         CS_NUM_UP-1:0] xw_run_q;
  reg     [               UPW-1:0] xw_idx_q         [0:CS_NUM_UP-1];
  reg     [         CS_NUM_UP-1:0] xw_ended_q;
  reg                              xw_cp_valid_q;
  reg     [               UPW-1:0] xw_cp_idx_q;

  // secondary locks in the upstream table, one per slot
  reg     [         NUM_SLOTS-1:0] sec_busy_q;
  reg     [         NUM_SLOTS-1:0] sec_pend_q;
  reg     [               UPW-1:0] sec_idx_q        [0:NUM_SLOTS-1];
  reg     [         NUM_SLOTS-1:0] sec_good_q;
  reg     [         NUM_SLOTS-1:0] sec_last_q;
  reg     [         CS_BCNT_W-1:0] sec_next_q       [0:NUM_SLOTS-1];
  reg     [         NUM_SLOTS-1:0] sec_in;
  reg                              sec_drain;
  reg                              sec_drain_held;
  reg                              sec_in_good;
  reg                              sec_in_last;
  reg     [         CS_BCNT_W-1:0] sec_in_next;
  reg     [            SLOT_W-1:0] sec_drain_slot;
  reg                              sec_cl_valid_q;
  reg     [               UPW-1:0] sec_cl_idx_q;
  reg                              sec_cl_good_q;
  reg                              sec_cl_last_q;
  reg     [         CS_BCNT_W-1:0] sec_cl_next_q;

  // stale counts
  reg     [CS_ORT_STALE_CNT_W-1:0] stale_count_q    [       0:NP-1];

  // shared compare port, round robin among the slots
  always @* begin
    lk_shared_req   = ing_ort_lk_valid[NP-1:2] & ing_ort_lk_upalso[NP-1:2];
    lk_shared_any   = 1'b0;
    lk_shared_next  = 1'b0;
    lk_shared_first = {SLOT_W{1'b0}};
    lk_shared_above = {SLOT_W{1'b0}};
    for (k = NUM_SLOTS - 1; k >= 0; k = k - 1) begin
      if (lk_shared_req[k]) begin
        lk_shared_any   = 1'b1;
        lk_shared_first = k[SLOT_W-1:0];
        if (k[SLOT_W-1:0] >= lk_rr_q) begin
          lk_shared_next  = 1'b1;
          lk_shared_above = k[SLOT_W-1:0];
        end
      end
    end
    lk_shared_gnt = {NUM_SLOTS{1'b0}};
    if (lk_shared_any) lk_shared_gnt[lk_shared_next?lk_shared_above : lk_shared_first] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_valid_p1  <= {NP{1'b0}};
      lk_upalso_p1 <= {NP{1'b0}};
      lk_shared_p1 <= {NUM_SLOTS{1'b0}};
      lk_rr_q      <= {SLOT_W{1'b0}};
    end else begin
      lk_valid_p1  <= ing_ort_lk_valid;
      lk_upalso_p1 <= ing_ort_lk_upalso & {{NUM_SLOTS{1'b1}}, 2'b00};
      lk_shared_p1 <= lk_shared_gnt;
      for (k = 0; k < NUM_SLOTS; k = k + 1) begin
        if (lk_shared_gnt[k])
          lk_rr_q <= (k == NUM_SLOTS - 1) ? {SLOT_W{1'b0}} : k[SLOT_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < NP; k = k + 1) begin
      if (ing_ort_lk_valid[k]) lk_hdr_p1[k*CHDR_W+:CHDR_W] <= ing_ort_lk_hdr[k*CHDR_W+:CHDR_W];
    end
  end

  // A completion whose completer sits below the upstream bridge is a peer's,
  // turned back by the host. The compare is made in cycle 0 to keep it out
  // of the table compare.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usp_sec_q <= {CS_BR_BUS_W{1'b0}};
      usp_sub_q <= {CS_BR_BUS_W{1'b0}};
    end else begin
      usp_sec_q <= cfg_ort_sec_bus;
      usp_sub_q <= cfg_ort_sub_bus;
    end
  end

  // A lookup that its ingress gives up is kept from the table compare, so it
  // meets no entry and is stale. The valid is registered apart to keep the
  // mask off the compare.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_retry_p1 <= {CS_NUM_UP{1'b0}};
      lk_look_p1  <= {CS_NUM_UP{1'b0}};
    end else begin
      lk_retry_p1 <= ing_ort_lk_valid[CS_NUM_UP-1:0] & ing_ort_lk_retry;
      lk_look_p1  <= ing_ort_lk_valid[CS_NUM_UP-1:0] & ~ing_ort_lk_final;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < CS_NUM_UP; k = k + 1) begin
      if (ing_ort_lk_valid[k]) begin
        lk_peer_p1[k] <= (usp_sec_q != {CS_BR_BUS_W{1'b0}}) &&
            (ing_ort_lk_hdr[k*CHDR_W+32+CS_C1_CID_LSB+8+:CS_BR_BUS_W] >= usp_sec_q) &&
            (ing_ort_lk_hdr[k*CHDR_W+32+CS_C1_CID_LSB+8+:CS_BR_BUS_W] <= usp_sub_q);
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NP; g = g + 1) begin : g_fields
      wire [CHDR_W-1:0] hdr = lk_hdr_p1[g*CHDR_W+:CHDR_W];
      wire [BC_FIELD_W-1:0] bcnt_field = hdr[32+CS_C1_BCNT_LSB+:BC_FIELD_W];
      wire [CS_BCNT_W-1:0] bcnt = {bcnt_field == {BC_FIELD_W{1'b0}}, bcnt_field};
      wire [CS_LEN_W-1:0] len = hdr[CS_H0_LEN_LSB+:CS_LEN_W];
      wire [CS_BCNT_W-1:0] carried = {len == 10'd0, len, 2'b00} - {11'd0, hdr[64+CS_C2_LADDR_LSB+:2]};
      wire any = hdr[32+CS_C1_STATUS_LSB+:STATUS_W] != CS_CPL_SC;

      assign lk_key[g*CS_KEY_W+:CS_KEY_W] = {
        hdr[64+CS_C2_RID_LSB+:CS_RID_W],
        hdr[CS_H0_T9_BIT],
        hdr[CS_H0_T8_BIT],
        hdr[64+CS_C2_TAG_LSB+:8]
      };
      assign lk_bcnt[g*CS_BCNT_W+:CS_BCNT_W] = bcnt;
      assign lk_any[g] = any;
      assign lk_last[g] = any || !hdr[CS_H0_FMT_LSB+1] || (carried >= bcnt);
      assign lk_next[g*CS_BCNT_W+:CS_BCNT_W] = bcnt - carried;
    end
  endgenerate

  // The shared port's key fields are taken from the granted slot in cycle 0,
  // to keep the slot select out of the compare cycle.
  always @* begin
    sh_hdr = {CHDR_W{1'b0}};
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin
      if (lk_shared_gnt[k]) sh_hdr = ing_ort_lk_hdr[(2+k)*CHDR_W+:CHDR_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sh_valid_p1 <= 1'b0;
    else sh_valid_p1 <= lk_shared_any;
  end

  always @(posedge clk) begin
    if (lk_shared_any) begin
      sh_key_p1 <= {
        sh_hdr[64+CS_C2_RID_LSB+:CS_RID_W],
        sh_hdr[CS_H0_T9_BIT],
        sh_hdr[CS_H0_T8_BIT],
        sh_hdr[64+CS_C2_TAG_LSB+:8]
      };
      sh_bcnt_p1 <= {
        sh_hdr[32+CS_C1_BCNT_LSB+:BC_FIELD_W] == {BC_FIELD_W{1'b0}},
        sh_hdr[32+CS_C1_BCNT_LSB+:BC_FIELD_W]
      };
      sh_any_p1 <= sh_hdr[32+CS_C1_STATUS_LSB+:STATUS_W] != CS_CPL_SC;
    end
  end

  // A later part of a redirected peer read that comes up ahead of its
  // earlier parts on the other upstream port is parked by its ingress while
  // it has room, and otherwise waits at the lookup. A retry of a parked part
  // parks it again. The room seen is a cycle old, so no park is given in the
  // cycle after one.
  always @* begin
    for (k = 0; k < CS_NUM_UP; k = k + 1) begin
      xw_cand[k] = lk_valid_p1[k] && lk_peer_p1[k] && !lk_any[k] && !own_hold[k] && up_hit[k] &&
          up_above[k] && !up_quar[k] && !up_locked[k] && !up_taken[k] && !up_behind[k] &&
          !dec_block[k];
      xw_park_new[k] = xw_cand[k] && !lk_retry_p1[k] && ing_ort_park_room[k] && !park_given_q[k];
      xw_park[k] = xw_park_new[k] || (xw_cand[k] && lk_retry_p1[k]);
      xw_wait[k] = xw_cand[k] && !lk_retry_p1[k] && !xw_park_new[k] && !xw_ended_q[k];
    end
  end

  // A write-off of the waiting part's request ends its wait, a mark without
  // a rewrite in its cycle. A re-issue does not, because the answer to a
  // re-issue can be split across the ports like any other.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xw_cp_valid_q <= 1'b0;
      xw_cp_idx_q   <= {UPW{1'b0}};
      xw_ended_q    <= {CS_NUM_UP{1'b0}};
    end else begin
      xw_cp_valid_q <= fo_ort_cp_valid && !fo_ort_rw_valid;
      xw_cp_idx_q   <= fo_ort_cp_idx;
      for (k = 0; k < CS_NUM_UP; k = k + 1) begin
        if (xw_end_q[k]) xw_ended_q[k] <= 1'b0;
        else if (xw_cp_valid_q && xw_cp_idx_q == xw_idx_q[k] && (xw_run_q[k] || xw_seen_q[k]))
          xw_ended_q[k] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < CS_NUM_UP; k = k + 1) begin
      if (lk_valid_p1[k] && !dec_block[k] && !lk_retry_p1[k]) xw_idx_q[k] <= up_idx[k*UPW+:UPW];
    end
  end

  // The wait runs from its first answer until a lookup of the ingress
  // answers anything else. The two lookups forced to wait behind a wait, a
  // full hold queue and the retries of parked parts leave it running. Its
  // events are registered to keep them off the compare.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xw_seen_q <= {CS_NUM_UP{1'b0}};
      xw_end_q  <= {CS_NUM_UP{1'b0}};
      xw_run_q  <= {CS_NUM_UP{1'b0}};
    end else begin
      xw_seen_q <= xw_wait;
      xw_end_q  <= lk_valid_p1[CS_NUM_UP-1:0] & ~dec_block[CS_NUM_UP-1:0] & ~xw_wait & ~lk_retry_p1;
      for (k = 0; k < CS_NUM_UP; k = k + 1) begin
        if (xw_end_q[k]) xw_run_q[k] <= 1'b0;
        else if (xw_seen_q[k]) xw_run_q[k] <= 1'b1;
      end
    end
  end

  // decisions of the compare stage
  always @* begin
    dec_grant = {NP{1'b0}};
    dec_wait  = {NP{1'b0}};
    dec_idx   = {NP * UPW{1'b0}};
    dec_sec   = {NP{1'b0}};
    up_grant  = {UP_LK{1'b0}};
    ds_grant  = {NUM_SLOTS{1'b0}};
    for (k = 0; k < 2; k = k + 1) begin
      if (own_hold[k]) begin
        dec_grant[k] = lk_valid_p1[k] && up_hit[k] && own_pass[k] && !up_taken[k] &&
            !up_behind[k] && !dec_block[k];
        dec_wait[k] = lk_valid_p1[k] && !dec_grant[k];
      end else begin
        dec_grant[k] = lk_valid_p1[k] && up_hit[k] && up_ok[k] && !up_locked[k] && !up_taken[k] &&
            !up_behind[k] && !dec_block[k];
        dec_wait[k] = lk_valid_p1[k] && ((up_hit[k] && (up_locked[k] || up_taken[k] ||
            up_behind[k])) || dec_block[k] || xw_wait[k]);
      end
      dec_idx[k*UPW+:UPW] = up_idx[k*UPW+:UPW];
      up_grant[k] = dec_grant[k];
    end
    for (k = 0; k < NUM_SLOTS; k = k + 1) begin : slot_decision
      reg sec_match;
      reg sec_block;
      sec_match = lk_upalso_p1[2+k] && lk_shared_p1[k] && up_hit[LK_SHARED] && up_ok[LK_SHARED];
      sec_block = lk_upalso_p1[2+k] && (!lk_shared_p1[k] || (up_hit[LK_SHARED] &&
          (up_locked[LK_SHARED] || up_taken[LK_SHARED])) || (sec_match && sec_busy_q[k]));
      if (own_hold[2+k]) begin
        dec_grant[2+k] = lk_valid_p1[2+k] && ds_hit[k] && own_pass[2+k] && !sec_block &&
            !dec_block[2+k];
        dec_wait[2+k] = lk_valid_p1[2+k] && !dec_grant[2+k];
      end else begin
        dec_grant[2+k] = lk_valid_p1[2+k] && ds_hit[k] && ds_ok[k] && !ds_locked[k] &&
            !sec_block && !dec_block[2+k];
        dec_wait[2+k] = lk_valid_p1[2+k] &&
            ((ds_hit[k] && (ds_locked[k] || (ds_ok[k] && sec_block))) || dec_block[2+k]);
      end
      dec_idx[(2+k)*UPW+:UPW] = {{UPW - DSW{1'b0}}, ds_idx[k*DSW+:DSW]};
      dec_sec[2+k] = dec_grant[2+k] && sec_match;
      ds_grant[k] = dec_grant[2+k];
      if (dec_sec[2+k]) up_grant[LK_SHARED] = 1'b1;
    end
  end

  // The two lookups presented behind a wait on the same port also wait. They
  // are in flight before the ingress sees the wait, and it asks again from the
  // waiting completion, so its answers keep their order.
  assign dec_block = pend_full | lk_wait_real_q | lk_wait_real_d_q;
  assign dec_stale = lk_valid_p1 & ~dec_grant & ~dec_wait & {{NUM_SLOTS{1'b1}}, ~xw_park};

  // a stale last part meeting an entry with copies outstanding ends one copy
  always @* begin
    for (k = 0; k < 2; k = k + 1)
    up_late[k] = dec_stale[k] && up_hit[k] && lk_last[k] && (up_quar[k] || up_copy[k]);
  end

  // answers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ort_ing_lk_done  <= {NP{1'b0}};
      ort_ing_lk_hit   <= {NP{1'b0}};
      ort_ing_lk_wait  <= {NP{1'b0}};
      ort_ing_lk_park  <= {CS_NUM_UP{1'b0}};
      ort_ing_lk_path  <= {CS_NUM_UP{1'b0}};
      ort_ing_lk_moved <= {CS_NUM_UP{1'b0}};
      park_given_q     <= {CS_NUM_UP{1'b0}};
      ort_ing_lk_last  <= {NP{1'b0}};
      ort_ing_lk_tbl   <= {NP * TBL_W{1'b0}};
      ort_ing_lk_idx   <= {NP * UPW{1'b0}};
      lk_wait_real_q   <= {NP{1'b0}};
      lk_wait_real_d_q <= {NP{1'b0}};
    end else begin
      ort_ing_lk_done <= lk_valid_p1;
      ort_ing_lk_hit <= dec_grant;
      ort_ing_lk_wait <= dec_wait;
      // park with wait: the later part waits for a free park slot
      ort_ing_lk_park <= xw_park | xw_wait;
      ort_ing_lk_path <= up_path[CS_NUM_UP-1:0];
      ort_ing_lk_moved <= up_copy[CS_NUM_UP-1:0];
      park_given_q <= xw_park_new;
      ort_ing_lk_last <= lk_last & dec_grant;
      ort_ing_lk_idx <= dec_idx;
      // a retry of a parked part is never presented again in the lookup
      // order, so its wait forces none behind it
      lk_wait_real_q   <= dec_wait & ~lk_wait_real_q & ~lk_wait_real_d_q &
          {{NUM_SLOTS{1'b1}}, ~lk_retry_p1};
      lk_wait_real_d_q <= lk_wait_real_q;
      for (k = 0; k < NP; k = k + 1) begin
        ort_ing_lk_tbl[k*TBL_W+:TBL_W] <= (k < 2) ? {TBL_W{1'b0}} : k[TBL_W-1:0] - 1'b1;
      end
    end
  end

  // key checks of the upstream egresses, new requests and polls alike
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ort_ing_reuse_valid <= {CS_NUM_UP{1'b0}};
    else ort_ing_reuse_valid <= egr_ort_qk_valid[CS_NUM_UP-1:0];
  end

  always @(posedge clk) ort_ing_reuse_key <= egr_ort_qk_key[0+:CS_NUM_UP*CS_KEY_W];

  // Stale answers are only counted here. The ingress raises the error event
  // at its verdict, where an LCRC or ECRC failure of the same TLP is known
  // and takes precedence.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NP; k = k + 1) stale_count_q[k] <= {CS_ORT_STALE_CNT_W{1'b0}};
    end else begin
      for (k = 0; k < NP; k = k + 1) begin
        if (dec_stale[k] && !(&stale_count_q[k])) stale_count_q[k] <= stale_count_q[k] + 1'b1;
      end
    end
  end

  generate
    for (g = 0; g < NP; g = g + 1) begin : g_stale
      assign ort_stale_count[g*CS_ORT_STALE_CNT_W+:CS_ORT_STALE_CNT_W] = stale_count_q[g];
    end
  endgenerate

  // Updates of the hits, closed in the order of the answers. A lookup that
  // meets an entry this ingress still holds is judged against the newest
  // hold, as if every hold before it closes good. A bad close voids the later
  // holds of its entry, and the ingress drops those completions as stale.
  generate
    for (g = 0; g < NP; g = g + 1) begin : g_pend
      reg     [       UPW-1:0] idx_q     [0:PEND_D-1];
      reg     [  CS_KEY_W-1:0] key_q     [0:PEND_D-1];
      reg     [ CS_BCNT_W-1:0] next_q    [0:PEND_D-1];
      reg     [    PEND_D-1:0] last_q;
      reg     [    PEND_D-1:0] sec_q;
      reg     [    PEND_D-1:0] void_q;
      reg     [PEND_CNT_W-1:0] count_q;
      wire    [    PEND_D-1:0] live;
      wire    [    PEND_D-1:0] same;
      wire    [    PEND_D-1:0] match;
      wire    [    PEND_D-1:0] pass;
      reg     [    PEND_D-1:0] newer;
      wire    [    PEND_D-1:0] newest;
      wire                     bad_close;
      wire                     void_new;
      /* verilator lint_off UNUSEDSIGNAL */  // a full queue takes no grant
      wire    [PEND_CNT_W-1:0] slot;
      /* verilator lint_on UNUSEDSIGNAL */
      integer                  j;

      // head in slot 0, every slot judged in parallel
      genvar gj;
      for (gj = 0; gj < PEND_D; gj = gj + 1) begin : g_pos
        assign live[gj] = gj < count_q;
        assign same[gj] = live[gj] && (gj != 0) && (idx_q[gj] == idx_q[0]);
        assign match[gj] = live[gj] && !(gj == 0 && cl_valid[g]) &&
            (key_q[gj] == lk_key[g*CS_KEY_W+:CS_KEY_W]);
        assign pass[gj] = !void_q[gj] && !last_q[gj] &&
            (lk_any[g] || next_q[gj] == lk_bcnt[g*CS_BCNT_W+:CS_BCNT_W]);
      end

      assign pend_full[g] = count_q == PEND_D[PEND_CNT_W-1:0];
      assign pend_empty[g] = count_q == {PEND_CNT_W{1'b0}};
      assign cl_valid[g] = ing_ort_cl_valid[g] && !pend_empty[g];
      assign cl_good[g] = ing_ort_cl_good[g] && !void_q[0];
      assign cl_keep[g] = |same;
      assign cl_idx[g*UPW+:UPW] = idx_q[0];
      assign cl_bcnt[g*CS_BCNT_W+:CS_BCNT_W] = next_q[0];
      assign cl_last[g] = last_q[0];
      assign cl_sec[g] = sec_q[0];
      assign ort_ing_cl_void[g] = !pend_empty[g] && void_q[0];
      assign bad_close = cl_valid[g] && !cl_good[g];
      assign slot = count_q - {{PEND_CNT_W - 1{1'b0}}, cl_valid[g]};

      // newest hold of the entry the lookup meets
      always @* begin
        newer[PEND_D-1] = 1'b0;
        for (j = PEND_D - 2; j >= 0; j = j - 1) newer[j] = newer[j+1] || match[j+1];
      end

      assign newest = match & ~newer;
      assign own_hold[g] = |match;
      assign own_pass[g] = |(newest & pass);

      // A hit granted on top of holds that a bad close voids in the same cycle
      // is voided as well, which keeps the close out of the decision.
      assign void_new = bad_close && |(newest & same);

      // A lookup writes its hold at the tail whether it is granted or not, and
      // the grant only counts it, to keep the grant off the enables of the
      // hold registers. A tail slot that is not counted is never read.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {PEND_CNT_W{1'b0}};
          last_q  <= {PEND_D{1'b0}};
          sec_q   <= {PEND_D{1'b0}};
          void_q  <= {PEND_D{1'b0}};
        end else begin
          count_q <= slot + {{PEND_CNT_W - 1{1'b0}}, dec_grant[g]};
          if (cl_valid[g]) begin
            last_q <= last_q >> 1;
            sec_q  <= sec_q >> 1;
            void_q <= (void_q | ({PEND_D{bad_close}} & same)) >> 1;
          end
          if (lk_valid_p1[g] && !slot[PEND_CNT_W-1]) begin
            last_q[slot[PEND_CNT_W-2:0]] <= lk_last[g];
            sec_q[slot[PEND_CNT_W-2:0]]  <= dec_sec[g];
            void_q[slot[PEND_CNT_W-2:0]] <= void_new;
          end
        end
      end

      always @(posedge clk) begin
        for (j = 0; j < PEND_D; j = j + 1) begin
          if (lk_valid_p1[g] && slot == j[PEND_CNT_W-1:0]) begin
            idx_q[j]  <= dec_idx[g*UPW+:UPW];
            key_q[j]  <= lk_key[g*CS_KEY_W+:CS_KEY_W];
            next_q[j] <= lk_next[g*CS_BCNT_W+:CS_BCNT_W];
          end else if (cl_valid[g] && j + 1 < PEND_D) begin
            idx_q[j]  <= idx_q[j+1];
            key_q[j]  <= key_q[j+1];
            next_q[j] <= next_q[j+1];
          end
        end
      end
    end
  endgenerate

  // Secondary updates drain one per cycle into the upstream table, held ones
  // first, lowest slot first. A close that finds none held goes straight to
  // the close register, so its upstream entry is released in the next cycle.
  always @* begin
    sec_drain = 1'b0;
    sec_drain_held = |sec_pend_q;
    sec_drain_slot = {SLOT_W{1'b0}};
    sec_in_good = 1'b0;
    sec_in_last = 1'b0;
    sec_in_next = {CS_BCNT_W{1'b0}};
    for (k = NUM_SLOTS - 1; k >= 0; k = k - 1) begin
      sec_in[k] = cl_valid[2+k] && cl_sec[2+k];
      if (sec_drain_held ? sec_pend_q[k] : sec_in[k]) begin
        sec_drain = 1'b1;
        sec_drain_slot = k[SLOT_W-1:0];
        sec_in_good = cl_good[2+k];
        sec_in_last = cl_last[2+k];
        sec_in_next = cl_bcnt[(2+k)*CS_BCNT_W+:CS_BCNT_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_busy_q <= {NUM_SLOTS{1'b0}};
      sec_pend_q <= {NUM_SLOTS{1'b0}};
      sec_good_q <= {NUM_SLOTS{1'b0}};
      sec_last_q <= {NUM_SLOTS{1'b0}};
      for (k = 0; k < NUM_SLOTS; k = k + 1) begin
        sec_idx_q[k]  <= {UPW{1'b0}};
        sec_next_q[k] <= {CS_BCNT_W{1'b0}};
      end
    end else begin
      for (k = 0; k < NUM_SLOTS; k = k + 1) begin
        if (dec_sec[2+k]) begin
          sec_busy_q[k] <= 1'b1;
          sec_idx_q[k]  <= up_idx[LK_SHARED*UPW+:UPW];
        end
        if (sec_in[k]) begin
          sec_pend_q[k] <= 1'b1;
          sec_good_q[k] <= cl_good[2+k];
          sec_last_q[k] <= cl_last[2+k];
          sec_next_q[k] <= cl_bcnt[(2+k)*CS_BCNT_W+:CS_BCNT_W];
        end
        if (sec_drain && sec_drain_slot == k[SLOT_W-1:0]) begin
          sec_pend_q[k] <= 1'b0;
          sec_busy_q[k] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_cl_valid_q <= 1'b0;
      sec_cl_idx_q   <= {UPW{1'b0}};
      sec_cl_good_q  <= 1'b0;
      sec_cl_last_q  <= 1'b0;
      sec_cl_next_q  <= {CS_BCNT_W{1'b0}};
    end else begin
      sec_cl_valid_q <= sec_drain;
      sec_cl_idx_q   <= sec_idx_q[sec_drain_slot];
      if (sec_drain_held) begin
        sec_cl_good_q <= sec_good_q[sec_drain_slot];
        sec_cl_last_q <= sec_last_q[sec_drain_slot];
        sec_cl_next_q <= sec_next_q[sec_drain_slot];
      end else begin
        sec_cl_good_q <= sec_in_good;
        sec_cl_last_q <= sec_in_last;
        sec_cl_next_q <= sec_in_next;
      end
    end
  end

  // Completions of one request that reach the tracker through both upstream
  // ingresses leave in the order they were counted. A part waits while a
  // part of its key counted on the other ingress has not left its egress.
  wire [CS_NUM_UP-1:0] ln_cpl;

  generate
    for (g = 0; g < CS_NUM_UP; g = g + 1) begin : g_ln_cls
      assign ln_cpl[g] = ing_ort_ln_cls[g*CS_CLS_W+:CS_CLS_W] == CS_CLS_CPL[CS_CLS_W-1:0];
    end
  endgenerate

  cs_ort_ord #(
      .ENTRIES(CS_DESC_UP_ENTRIES),
      .IDX_W  (DIW),
      .NCOMMIT(NS),
      .KEY_W  (CS_KEY_W),
      .HDR_W  (CHDR_W)
  ) u_ord (
      .clk             (clk),
      .rst_n           (rst_n),
      .ord_link_valid  (ing_ort_ln_valid),
      .ord_link_taken  (ing_ort_ln_taken),
      .ord_link_cpl    (ln_cpl),
      .ord_link_idx    (ing_ort_ln_idx),
      .ord_link_hdr    (ing_ort_ln_hdr),
      .ord_bad_valid   (ing_ort_ln_bad),
      .ord_bad_idx     (ing_ort_ln_bad_idx),
      .ord_commit_valid(xb_ort_commit_valid),
      .ord_commit_idx  (xb_ort_commit_idx),
      .ord_lk_key      (lk_key[0+:CS_NUM_UP*CS_KEY_W]),
      .ord_lk_behind   (up_behind)
  );

  // upstream table
  wire [2*CS_ORT_CNT_W-1:0] up_count;

  cs_ort_tbl #(
      .ENTRIES  (CS_ORT_UP_ENTRIES),
      .IDX_W    (UPW),
      .NREG     (2),
      .NLK      (UP_LK),
      .NCL      (UP_LK),
      .PATH_MAX (CS_ORT_UP_PER_PATH),
      .HDR_W    (CS_HDR_BITS),
      .KEY_W    (CS_KEY_W),
      .BCNT_W   (CS_BCNT_W),
      .KIND_W   (CS_ORT_KIND_W),
      .CNT_W    (CS_ORT_CNT_W),
      .QUAR     (1),
      .QUAR_TICK(CS_ORT_QUAR_TICK),
      .OFFER_W  (CS_ORT_OFFER_W),
      .NCHK     (FO_CHK)
  ) u_up (
      .clk           (clk),
      .rst_n         (rst_n),
      .tbl_rsv_ok    (ort_egr_rsv_ok[1:0]),
      .tbl_rsv_idx   (ort_egr_rsv_idx[0+:2*UPW]),
      .tbl_rsv_next  (ort_egr_rsv_next[0+:2*UPW]),
      .tbl_rsv_avail (ort_egr_rsv_avail[0+:2*CS_ORT_OFFER_W]),
      .tbl_rsv_valid (egr_ort_rsv_valid[1:0]),
      .tbl_key_valid (egr_ort_key_valid[1:0]),
      .tbl_key_idx   (egr_ort_key_idx[0+:2*UPW]),
      .tbl_key_hdr   (egr_ort_key_hdr[0+:2*CS_HDR_BITS]),
      .tbl_free_valid(egr_ort_free_valid[1:0]),
      .tbl_free_idx  (egr_ort_free_idx[0+:2*UPW]),
      .tbl_lk_valid  ({sh_valid_p1, lk_look_p1}),
      .tbl_lk_key    ({sh_key_p1, lk_key[0+:2*CS_KEY_W]}),
      .tbl_lk_bcnt   ({sh_bcnt_p1, lk_bcnt[0+:2*CS_BCNT_W]}),
      .tbl_lk_any    ({sh_any_p1, lk_any[1:0]}),
      .tbl_lk_yield  ({1'b0, lk_peer_p1 & ~lk_any[1:0]}),
      .tbl_lk_hit    (up_hit),
      .tbl_lk_ok     (up_ok),
      .tbl_lk_locked (up_locked),
      .tbl_lk_taken  (up_taken),
      .tbl_lk_quar   (up_quar),
      .tbl_lk_copy   (up_copy),
      .tbl_lk_above  (up_above),
      .tbl_lk_path   (up_path),
      .tbl_lk_late   ({1'b0, up_late}),
      .tbl_lk_idx    (up_idx),
      .tbl_lk_grant  (up_grant),
      .tbl_cl_valid  ({sec_cl_valid_q, cl_valid[1:0]}),
      .tbl_cl_idx    ({sec_cl_idx_q, cl_idx[0+:2*UPW]}),
      .tbl_cl_good   ({sec_cl_good_q, cl_good[1:0]}),
      .tbl_cl_keep   ({1'b0, cl_keep[1:0]}),
      .tbl_cl_bcnt   ({sec_cl_next_q, cl_bcnt[0+:2*CS_BCNT_W]}),
      .tbl_cl_last   ({sec_cl_last_q, cl_last[1:0]}),
      .tbl_walk_en   (fo_ort_walk_en),
      .tbl_walk_path (fo_ort_walk_path),
      .tbl_walk_ready(fo_ort_walk_ready),
      .tbl_walk_valid(ort_fo_walk_valid),
      .tbl_walk_idx  (ort_fo_walk_idx),
      .tbl_walk_hdr  (ort_fo_walk_hdr),
      .tbl_walk_kind (ort_fo_walk_kind),
      .tbl_walk_bad  (ort_fo_walk_bad),
      .tbl_walk_rem  (ort_fo_walk_rem),
      .tbl_walk_sbe  (ort_err_sbe[0]),
      .tbl_walk_dbe  (ort_err_dbe[0]),
      .tbl_walk_idle (ort_fo_walk_idle),
      .tbl_rw_valid  (fo_ort_rw_valid),
      .tbl_rw_idx    (fo_ort_rw_idx),
      .tbl_rw_path   (fo_ort_rw_path),
      .tbl_path_up   (dll_ort_active),
      .tbl_chk_idx   (fo_ort_chk_idx),
      .tbl_chk_live  (ort_fo_chk_live),
      .tbl_chk_rem   (ort_fo_chk_rem),
      .tbl_path_count(up_count),
      .tbl_cp_valid  (fo_ort_cp_valid),
      .tbl_cp_idx    (fo_ort_cp_idx),
      .tbl_qk_valid  (egr_ort_qk_valid[1:0]),
      .tbl_qk_key    (egr_ort_qk_key[0+:2*CS_KEY_W]),
      .tbl_qk_new    (egr_ort_qk_new[1:0]),
      .tbl_qk_idx    (egr_ort_qk_idx[0+:2*UPW]),
      .tbl_qk_hold   (ort_egr_qk_hold[1:0])
  );

  assign ort_fo_path_count = up_count;

  // slot tables
  generate
    for (g = 0; g < NUM_SLOTS; g = g + 1) begin : g_slot
      /* verilator lint_off UNUSEDSIGNAL */  // a slot table has one path
      wire [2*CS_ORT_CNT_W-1:0] slot_count;
      /* verilator lint_on UNUSEDSIGNAL */
      /* verilator lint_off UNUSEDSIGNAL */  // no failover walk over a slot table
      wire [FO_CHK-1:0] slot_chk_live;
      wire [FO_CHK*CS_BCNT_W-1:0] slot_chk_rem;
      /* verilator lint_on UNUSEDSIGNAL */

      assign ort_egr_rsv_idx[(2+g)*UPW+DSW+:UPW-DSW] = {UPW - DSW{1'b0}};
      assign ort_egr_rsv_next[(2+g)*UPW+DSW+:UPW-DSW] = {UPW - DSW{1'b0}};
      assign ort_cont_empty[g] = slot_count[0+:CS_ORT_CNT_W] == {CS_ORT_CNT_W{1'b0}};
      assign ort_cont_count[g*CS_ORT_CNT_W+:CS_ORT_CNT_W] = slot_count[0+:CS_ORT_CNT_W];

      cs_ort_tbl #(
          .ENTRIES (CS_ORT_DS_ENTRIES),
          .IDX_W   (DSW),
          .NREG    (1),
          .NLK     (1),
          .NCL     (1),
          .PATH_MAX(CS_ORT_DS_ENTRIES),
          .HDR_W   (CS_HDR_BITS),
          .KEY_W   (CS_KEY_W),
          .BCNT_W  (CS_BCNT_W),
          .KIND_W  (CS_ORT_KIND_W),
          .CNT_W   (CS_ORT_CNT_W),
          .OFFER_W (CS_ORT_OFFER_W),
          .NCHK    (FO_CHK)
      ) u_slot (
          .clk           (clk),
          .rst_n         (rst_n),
          .tbl_rsv_ok    (ort_egr_rsv_ok[2+g]),
          .tbl_rsv_idx   (ort_egr_rsv_idx[(2+g)*UPW+:DSW]),
          .tbl_rsv_next  (ort_egr_rsv_next[(2+g)*UPW+:DSW]),
          .tbl_rsv_avail (ort_egr_rsv_avail[(2+g)*CS_ORT_OFFER_W+:CS_ORT_OFFER_W]),
          .tbl_rsv_valid (egr_ort_rsv_valid[2+g]),
          .tbl_key_valid (egr_ort_key_valid[2+g]),
          .tbl_key_idx   (egr_ort_key_idx[(2+g)*UPW+:DSW]),
          .tbl_key_hdr   (egr_ort_key_hdr[(2+g)*CS_HDR_BITS+:CS_HDR_BITS]),
          .tbl_free_valid(egr_ort_free_valid[2+g]),
          .tbl_free_idx  (egr_ort_free_idx[(2+g)*UPW+:DSW]),
          .tbl_lk_valid  (lk_valid_p1[2+g]),
          .tbl_lk_key    (lk_key[(2+g)*CS_KEY_W+:CS_KEY_W]),
          .tbl_lk_bcnt   (lk_bcnt[(2+g)*CS_BCNT_W+:CS_BCNT_W]),
          .tbl_lk_any    (lk_any[2+g]),
          .tbl_lk_yield  (1'b0),
          .tbl_lk_hit    (ds_hit[g]),
          .tbl_lk_ok     (ds_ok[g]),
          .tbl_lk_locked (ds_locked[g]),
          .tbl_lk_taken  (ds_taken[g]),
          .tbl_lk_quar   (ds_quar[g]),
          .tbl_lk_copy   (ds_copy[g]),
          .tbl_lk_above  (ds_above[g]),
          .tbl_lk_path   (ds_path[g]),
          .tbl_lk_late   (1'b0),
          .tbl_lk_idx    (ds_idx[g*DSW+:DSW]),
          .tbl_lk_grant  (ds_grant[g]),
          .tbl_cl_valid  (cl_valid[2+g]),
          .tbl_cl_idx    (cl_idx[(2+g)*UPW+:DSW]),
          .tbl_cl_good   (cl_good[2+g]),
          .tbl_cl_keep   (cl_keep[2+g]),
          .tbl_cl_bcnt   (cl_bcnt[(2+g)*CS_BCNT_W+:CS_BCNT_W]),
          .tbl_cl_last   (cl_last[2+g]),
          .tbl_walk_en   (cont_ort_walk_en[g]),
          .tbl_walk_path (1'b0),
          .tbl_walk_ready(cont_ort_walk_ready[g]),
          .tbl_walk_valid(ort_cont_walk_valid[g]),
          .tbl_walk_idx  (ort_cont_walk_idx[g*DSW+:DSW]),
          .tbl_walk_hdr  (ort_cont_walk_hdr[g*CS_HDR_BITS+:CS_HDR_BITS]),
          .tbl_walk_kind (ort_cont_walk_kind[g*CS_ORT_KIND_W+:CS_ORT_KIND_W]),
          .tbl_walk_bad  (ort_cont_walk_bad[g]),
          .tbl_walk_rem  (ort_cont_walk_rem[g*CS_BCNT_W+:CS_BCNT_W]),
          .tbl_walk_sbe  (ort_err_sbe[1+g]),
          .tbl_walk_dbe  (ort_err_dbe[1+g]),
          .tbl_walk_idle (ort_cont_walk_idle[g]),
          .tbl_rw_valid  (1'b0),
          .tbl_rw_idx    ({DSW{1'b0}}),
          .tbl_rw_path   (1'b0),
          .tbl_path_up   (2'b00),
          .tbl_chk_idx   ({FO_CHK * DSW{1'b0}}),
          .tbl_chk_live  (slot_chk_live),
          .tbl_chk_rem   (slot_chk_rem),
          .tbl_path_count(slot_count),
          .tbl_cp_valid  (1'b0),
          .tbl_cp_idx    ({DSW{1'b0}}),
          .tbl_qk_valid  (egr_ort_qk_valid[2+g]),
          .tbl_qk_key    (egr_ort_qk_key[(2+g)*CS_KEY_W+:CS_KEY_W]),
          .tbl_qk_new    (egr_ort_qk_new[2+g]),
          .tbl_qk_idx    (egr_ort_qk_idx[(2+g)*UPW+:DSW]),
          .tbl_qk_hold   (ort_egr_qk_hold[2+g])
      );
    end
  endgenerate

endmodule
