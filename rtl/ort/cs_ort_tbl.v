module cs_ort_tbl #(
    parameter integer ENTRIES = 128,
    parameter integer IDX_W = 7,
    parameter integer NREG = 1,
    parameter integer NLK = 1,
    parameter integer NCL = 1,
    parameter integer PATH_MAX = 512,
    parameter integer HDR_W = 128,
    parameter integer KEY_W = 26,
    parameter integer BCNT_W = 13,
    parameter integer KIND_W = 2,
    parameter integer CNT_W = 11,
    parameter integer QUAR = 0,
    parameter integer QUAR_TICK = 10000,
    parameter integer OFFER_W = 4,
    parameter integer NCHK = 2
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // egress side, one region per egress
    output wire [        NREG-1:0] tbl_rsv_ok,
    output wire [  NREG*IDX_W-1:0] tbl_rsv_idx,
    output wire [  NREG*IDX_W-1:0] tbl_rsv_next,
    output wire [NREG*OFFER_W-1:0] tbl_rsv_avail,
    input  wire [        NREG-1:0] tbl_rsv_valid,
    input  wire [        NREG-1:0] tbl_key_valid,
    input  wire [  NREG*IDX_W-1:0] tbl_key_idx,
    input  wire [  NREG*HDR_W-1:0] tbl_key_hdr,
    input  wire [        NREG-1:0] tbl_free_valid,
    input  wire [  NREG*IDX_W-1:0] tbl_free_idx,
    // lookups in their compare stage
    input  wire [         NLK-1:0] tbl_lk_valid,
    input  wire [   NLK*KEY_W-1:0] tbl_lk_key,
    input  wire [  NLK*BCNT_W-1:0] tbl_lk_bcnt,
    input  wire [         NLK-1:0] tbl_lk_any,
    input  wire [         NLK-1:0] tbl_lk_yield,
    output reg  [         NLK-1:0] tbl_lk_hit,
    output reg  [         NLK-1:0] tbl_lk_ok,
    output reg  [         NLK-1:0] tbl_lk_locked,
    output reg  [         NLK-1:0] tbl_lk_taken,
    output reg  [         NLK-1:0] tbl_lk_quar,
    output reg  [         NLK-1:0] tbl_lk_copy,
    output reg  [         NLK-1:0] tbl_lk_above,
    output reg  [         NLK-1:0] tbl_lk_path,
    /* verilator lint_off UNUSEDSIGNAL */  // only the upstream table quarantines
    input  wire [         NLK-1:0] tbl_lk_late,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [   NLK*IDX_W-1:0] tbl_lk_idx,
    input  wire [         NLK-1:0] tbl_lk_grant,
    // closes with their update
    input  wire [         NCL-1:0] tbl_cl_valid,
    input  wire [   NCL*IDX_W-1:0] tbl_cl_idx,
    input  wire [         NCL-1:0] tbl_cl_good,
    input  wire [         NCL-1:0] tbl_cl_keep,
    input  wire [  NCL*BCNT_W-1:0] tbl_cl_bcnt,
    input  wire [         NCL-1:0] tbl_cl_last,
    // walk and path rewrite
    input  wire                    tbl_walk_en,
    input  wire                    tbl_walk_path,
    input  wire                    tbl_walk_ready,
    output wire                    tbl_walk_valid,
    output wire [       IDX_W-1:0] tbl_walk_idx,
    output wire [       HDR_W-1:0] tbl_walk_hdr,
    output wire [      KIND_W-1:0] tbl_walk_kind,
    output wire                    tbl_walk_bad,
    output wire [      BCNT_W-1:0] tbl_walk_rem,
    output wire                    tbl_walk_sbe,
    output wire                    tbl_walk_dbe,
    output wire                    tbl_walk_idle,
    input  wire                    tbl_rw_valid,
    input  wire [       IDX_W-1:0] tbl_rw_idx,
    input  wire                    tbl_rw_path,
    // DL_Active of each path, low for a slot table
    input  wire [             1:0] tbl_path_up,
    // entries asked again before their re-issue, answered a cycle later
    input  wire [  NCHK*IDX_W-1:0] tbl_chk_idx,
    output reg  [        NCHK-1:0] tbl_chk_live,
    output reg  [ NCHK*BCNT_W-1:0] tbl_chk_rem,
    // entries carried per path (per table when NREG is 1)
    output wire [     2*CNT_W-1:0] tbl_path_count,
    // copies of requests, and keys of requests about to be sent
    input  wire                    tbl_cp_valid,
    input  wire [       IDX_W-1:0] tbl_cp_idx,
    input  wire [        NREG-1:0] tbl_qk_valid,
    input  wire [  NREG*KEY_W-1:0] tbl_qk_key,
    input  wire [        NREG-1:0] tbl_qk_new,
    input  wire [  NREG*IDX_W-1:0] tbl_qk_idx,
    output wire [        NREG-1:0] tbl_qk_hold
);

  /* verilator lint_off UNUSEDPARAM */  // shared include files, most fields unused here
  `include "cs_params.vh"
  `include "cs_tlp.vh"
  `include "cs_ort.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer REG_W = (NREG > 1) ? $clog2(NREG) : 1;
  localparam integer ROW_AW = IDX_W - ((NREG > 1) ? $clog2(NREG) : 0);
  localparam integer REG_ENTRIES = ENTRIES / NREG;
  localparam integer WORDS = HDR_W / 64;
  localparam integer CHECK_W = WORDS * 8;
  localparam integer ROW_W = HDR_W + CHECK_W;
  localparam integer FREE_GROUP = 32;
  localparam integer PATH_ROOM = PATH_MAX - CS_ORT_OFFER_DEPTH;
  localparam [ENTRIES-1:0] HELD_RESET = held_reset(NREG);

  // the first entries of every region wait in its offer queue after reset
  function automatic [ENTRIES-1:0] held_reset;
    input integer regions;
    integer region;
    integer slot;
    begin
      held_reset = {ENTRIES{1'b0}};
      for (region = 0; region < regions; region = region + 1) begin
        for (slot = 0; slot < CS_ORT_OFFER_DEPTH; slot = slot + 1) begin
          held_reset[region*REG_ENTRIES+slot] = 1'b1;
        end
      end
    end
  endfunction

  // entry state
  reg     [   ENTRIES-1:0] tbl_occ_q;
  reg     [   ENTRIES-1:0] tbl_keyv_q;
  reg     [   ENTRIES-1:0] tbl_lock_q;
  reg     [   ENTRIES-1:0] tbl_path_q;
  reg     [   ENTRIES-1:0] tbl_checked_q;
  reg     [     KEY_W-1:0] tbl_key_q        [0:ENTRIES-1];
  reg     [    BCNT_W-1:0] tbl_rem_q        [0:ENTRIES-1];
  reg     [     CNT_W-1:0] tbl_count_q      [        0:1];

  // free entries preselected per region
  reg     [   ENTRIES-1:0] tbl_held_q;
  wire    [   ENTRIES-1:0] tbl_avail;
  wire    [      NREG-1:0] tbl_rsv_has;
  wire    [NREG*IDX_W-1:0] tbl_rsv_head;
  wire    [      NREG-1:0] tbl_rsv_take;
  wire    [      NREG-1:0] tbl_pick_valid;
  wire    [NREG*IDX_W-1:0] tbl_pick_idx;

  // rollbacks and path rewrites, one cycle after the ports
  reg     [      NREG-1:0] tbl_free_valid_q;
  reg     [NREG*IDX_W-1:0] tbl_free_idx_q;
  reg     [   ENTRIES-1:0] tbl_free_vec_q   [   0:NREG-1];
  reg     [      NREG-1:0] tbl_free_down    [        0:1];
  reg                      tbl_rw_valid_q;
  reg     [     IDX_W-1:0] tbl_rw_idx_q;
  reg                      tbl_rw_path_q;
  reg     [      NREG-1:0] tbl_free_counted;
  reg     [      NREG-1:0] tbl_sup_counted;
  reg     [       NCL-1:0] tbl_cl_counted;
  reg                      tbl_rw_leave;
  reg                      tbl_rw_apply;

  // compare results
  reg     [   ENTRIES-1:0] tbl_match        [    0:NLK-1];
  reg     [     IDX_W-1:0] tbl_quar_idx;
  reg                      tbl_key_eq;
  reg     [   ENTRIES-1:0] tbl_grant_vec;
  reg     [   ENTRIES-1:0] tbl_close_vec;
  wire    [   ENTRIES-1:0] tbl_retire_vec;
  reg     [   ENTRIES-1:0] tbl_close_retire;
  reg     [   ENTRIES-1:0] tbl_rollback;
  wire    [   ENTRIES-1:0] tbl_quar;
  wire    [   ENTRIES-1:0] tbl_copy;
  wire    [   ENTRIES-1:0] tbl_quar_start;
  wire    [   ENTRIES-1:0] tbl_quar_release;
  wire    [   ENTRIES-1:0] tbl_supersede;
  wire    [      NREG-1:0] tbl_sup_valid;
  wire    [    2*NREG-1:0] tbl_sup_down;
  wire    [NREG*IDX_W-1:0] tbl_sup_idx;

  // key checks of the cycle before, and checked keys not yet committed
  reg     [      NREG-1:0] tbl_qk_new_q;
  reg     [NREG*IDX_W-1:0] tbl_qk_idx_q;
  reg     [NREG*KEY_W-1:0] tbl_qk_key_q;
  reg     [      NREG-1:0] tbl_qk_near;
  reg     [   ENTRIES-1:0] tbl_checked_next;

  // walk
  wire                     tbl_walk_rd_en;
  wire    [     IDX_W-1:0] tbl_walk_rd_idx;
  wire    [   ENTRIES-1:0] tbl_walk_cand;
  wire    [     ROW_W-1:0] tbl_walk_row;
  wire    [     ROW_W-1:0] tbl_ram_rd_data  [   0:NREG-1];
  reg     [     REG_W-1:0] tbl_walk_reg_q;
  reg                      tbl_walk_path_q;

  integer                  i;
  integer                  p;
  integer                  q;
  integer                  c;
  integer                  r;

  // reservation
  genvar g;
  generate
    for (g = 0; g < NREG; g = g + 1) begin : g_region
      localparam [REG_W-1:0] REGION = g;
      localparam integer REGION_FIRST = g * REG_ENTRIES;
      wire region_read;
      wire [ROW_AW-1:0] head;
      wire [ROW_AW-1:0] second;
      wire [OFFER_W-1:0] queued;
      wire [ROW_AW-1:0] pick;
      wire [CHECK_W-1:0] check;
      genvar w;

      if (NREG > 1) begin : g_sel
        assign region_read = tbl_walk_rd_en && (tbl_walk_rd_idx[IDX_W-1-:REG_W] == REGION);
      end else begin : g_one
        assign region_read = tbl_walk_rd_en;
      end

      cs_ort_free #(
          .ENTRIES(REG_ENTRIES),
          .IDX_W  (ROW_AW),
          .GROUP  (FREE_GROUP),
          .DEPTH  (CS_ORT_OFFER_DEPTH)
      ) u_free (
          .clk            (clk),
          .rst_n          (rst_n),
          .free_vec       (tbl_avail[REGION_FIRST+:REG_ENTRIES]),
          .free_has       (tbl_rsv_has[g]),
          .free_idx       (head),
          .free_next_idx  (second),
          .free_count     (queued),
          .free_take      (tbl_rsv_take[g]),
          .free_pick_valid(tbl_pick_valid[g]),
          .free_pick_idx  (pick)
      );

      if (NREG > 1) begin : g_wide
        assign tbl_rsv_head[g*IDX_W+:IDX_W] = {REGION, head};
        assign tbl_rsv_next[g*IDX_W+:IDX_W] = {REGION, second};
        assign tbl_pick_idx[g*IDX_W+:IDX_W] = {REGION, pick};
      end else begin : g_narrow
        assign tbl_rsv_head[g*IDX_W+:IDX_W] = head;
        assign tbl_rsv_next[g*IDX_W+:IDX_W] = second;
        assign tbl_pick_idx[g*IDX_W+:IDX_W] = pick;
      end
      assign tbl_rsv_idx[g*IDX_W+:IDX_W] = tbl_rsv_head[g*IDX_W+:IDX_W];
      assign tbl_rsv_ok[g] = tbl_rsv_has[g] && (tbl_count_q[g] < PATH_MAX[CNT_W-1:0]);

      // Every queued entry may be taken while the path has room for all of
      // them, and one at a time near its limit, which keeps the path check a
      // compare with constants.
      assign tbl_rsv_avail[g*OFFER_W+:OFFER_W] =
          (tbl_count_q[g] <= PATH_ROOM[CNT_W-1:0]) ? queued :
          {{OFFER_W - 1{1'b0}}, tbl_rsv_ok[g]};

      // row check bits, above the header
      for (w = 0; w < WORDS; w = w + 1) begin : g_word
        cs_secded64_enc u_enc (
            .ecc_data (tbl_key_hdr[g*HDR_W+w*64+:64]),
            .ecc_check(check[w*8+:8])
        );
      end

      cs_ram_1r1w #(
          .DEPTH (REG_ENTRIES),
          .WIDTH (ROW_W),
          .ADDR_W(ROW_AW)
      ) u_row_ram (
          .clk(clk),
          .ram_wr_en(tbl_key_valid[g]),
          .ram_wr_addr(tbl_key_idx[g*IDX_W+:ROW_AW]),
          .ram_wr_data({check, tbl_key_hdr[g*HDR_W+:HDR_W]}),
          .ram_rd_en(region_read),
          .ram_rd_addr(tbl_walk_rd_idx[ROW_AW-1:0]),
          .ram_rd_data(tbl_ram_rd_data[g])
      );
    end
  endgenerate

  assign tbl_rsv_take = tbl_rsv_valid & tbl_rsv_has;
  assign tbl_avail = ~(tbl_occ_q | tbl_held_q);

  // parallel compare, with closes of this cycle forwarded by entry
  always @* begin
    tbl_lk_hit = {NLK{1'b0}};
    tbl_lk_ok = {NLK{1'b0}};
    tbl_lk_locked = {NLK{1'b0}};
    tbl_lk_taken = {NLK{1'b0}};
    tbl_lk_quar = {NLK{1'b0}};
    tbl_lk_copy = {NLK{1'b0}};
    tbl_lk_above = {NLK{1'b0}};
    tbl_lk_path = {NLK{1'b0}};
    tbl_lk_idx = {NLK * IDX_W{1'b0}};
    for (p = 0; p < NLK; p = p + 1) begin
      tbl_quar_idx = {IDX_W{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        tbl_key_eq = tbl_keyv_q[i] && (tbl_key_q[i] == tbl_lk_key[p*KEY_W+:KEY_W]);
        tbl_match[p][i] = tbl_key_eq && !tbl_quar[i] && !tbl_supersede[i];
        if (tbl_match[p][i]) begin
          tbl_lk_hit[p] = 1'b1;
          tbl_lk_idx[p*IDX_W+:IDX_W] = tbl_lk_idx[p*IDX_W+:IDX_W] | i[IDX_W-1:0];
          if (tbl_lock_q[i]) tbl_lk_locked[p] = 1'b1;
          if (tbl_copy[i]) tbl_lk_copy[p] = 1'b1;
          if (tbl_rem_q[i] == tbl_lk_bcnt[p*BCNT_W+:BCNT_W]) tbl_lk_ok[p] = 1'b1;
          if (tbl_rem_q[i] > tbl_lk_bcnt[p*BCNT_W+:BCNT_W]) tbl_lk_above[p] = 1'b1;
          if (tbl_path_q[i]) tbl_lk_path[p] = 1'b1;
        end
        if (tbl_key_eq && tbl_quar[i]) begin
          tbl_lk_quar[p] = 1'b1;
          tbl_quar_idx   = tbl_quar_idx | i[IDX_W-1:0];
        end
      end
      if (tbl_lk_any[p]) tbl_lk_ok[p] = 1'b1;
      // A live entry of the key wins over a quarantined one. The two meet only
      // when an egress granted the key without asking the quarantine.
      if (tbl_lk_hit[p]) begin
        tbl_lk_quar[p] = 1'b0;
      end else if (tbl_lk_quar[p]) begin
        tbl_lk_hit[p] = 1'b1;
        tbl_lk_copy[p] = 1'b1;
        tbl_lk_ok[p] = 1'b0;
        tbl_lk_above[p] = 1'b0;
        tbl_lk_idx[p*IDX_W+:IDX_W] = tbl_quar_idx;
      end
      for (c = 0; c < NCL; c = c + 1) begin
        if (tbl_cl_valid[c] && tbl_cl_idx[c*IDX_W+:IDX_W] == tbl_lk_idx[p*IDX_W+:IDX_W]) begin
          if (!tbl_cl_keep[c]) tbl_lk_locked[p] = 1'b0;
          if (tbl_cl_good[c] && tbl_cl_last[c]) tbl_lk_hit[p] = 1'b0;
          if (tbl_cl_good[c] && !tbl_cl_last[c]) begin
            tbl_lk_ok[p] = tbl_lk_any[p] ||
                (tbl_cl_bcnt[c*BCNT_W+:BCNT_W] == tbl_lk_bcnt[p*BCNT_W+:BCNT_W]);
            tbl_lk_above[p] = tbl_cl_bcnt[c*BCNT_W+:BCNT_W] > tbl_lk_bcnt[p*BCNT_W+:BCNT_W];
          end
        end
      end
      if (!tbl_lk_valid[p]) tbl_lk_hit[p] = 1'b0;
      // The lower port takes an entry that two ports meet in one cycle. A
      // lookup that yields, with a remaining count above its byte count,
      // passes only on holds of its own, which keep the entry locked, so it
      // takes nothing. Otherwise it would keep out a part that can pass for
      // as long as the two ports ask again in step.
      for (q = 0; q < p; q = q + 1) begin
        if (tbl_lk_hit[q] && !(tbl_lk_yield[q] && tbl_lk_above[q]) &&
            tbl_lk_idx[q*IDX_W+:IDX_W] == tbl_lk_idx[p*IDX_W+:IDX_W])
          tbl_lk_taken[p] = 1'b1;
      end
    end
  end

  // entry updates
  always @* begin
    tbl_grant_vec    = {ENTRIES{1'b0}};
    tbl_close_vec    = {ENTRIES{1'b0}};
    tbl_close_retire = {ENTRIES{1'b0}};
    tbl_rollback     = {ENTRIES{1'b0}};
    for (p = 0; p < NLK; p = p + 1) begin
      if (tbl_lk_grant[p]) tbl_grant_vec = tbl_grant_vec | tbl_match[p];
    end
    for (c = 0; c < NCL; c = c + 1) begin
      if (tbl_cl_valid[c]) begin
        if (!tbl_cl_keep[c]) tbl_close_vec[tbl_cl_idx[c*IDX_W+:IDX_W]] = 1'b1;
        if (tbl_cl_good[c] && tbl_cl_last[c]) tbl_close_retire[tbl_cl_idx[c*IDX_W+:IDX_W]] = 1'b1;
      end
    end
    for (r = 0; r < NREG; r = r + 1) begin
      tbl_rollback = tbl_rollback | tbl_free_vec_q[r];
    end
  end

  assign tbl_retire_vec = tbl_rollback | tbl_supersede | (tbl_close_retire & ~tbl_quar_start) |
      tbl_quar_release;

  // A request's key is written into its entry at the check, and the entry
  // counts for later checks from the cycle after next until it is keyed or
  // rolled back. The checks of the cycle between, and those of lower
  // egresses in the same cycle, are compared with the key directly.
  always @* begin
    for (r = 0; r < NREG; r = r + 1) begin
      tbl_qk_near[r] = 1'b0;
      for (q = 0; q < NREG; q = q + 1) begin
        if (tbl_qk_new_q[q] && tbl_qk_key_q[q*KEY_W+:KEY_W] == tbl_qk_key[r*KEY_W+:KEY_W])
          tbl_qk_near[r] = 1'b1;
        if (q < r && tbl_qk_valid[q] && tbl_qk_new[q] &&
            tbl_qk_key[q*KEY_W+:KEY_W] == tbl_qk_key[r*KEY_W+:KEY_W])
          tbl_qk_near[r] = 1'b1;
      end
    end
  end

  // a held request is marked as well, and its rollback clears the mark
  always @* begin
    tbl_checked_next = tbl_checked_q & ~tbl_rollback;
    for (r = 0; r < NREG; r = r + 1) begin
      if (tbl_qk_new_q[r] && tbl_occ_q[tbl_qk_idx_q[r*IDX_W+:IDX_W]] &&
          !tbl_rollback[tbl_qk_idx_q[r*IDX_W+:IDX_W]])
        tbl_checked_next[tbl_qk_idx_q[r*IDX_W+:IDX_W]] = 1'b1;
      if (tbl_key_valid[r]) tbl_checked_next[tbl_key_idx[r*IDX_W+:IDX_W]] = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_qk_new_q  <= {NREG{1'b0}};
      tbl_qk_idx_q  <= {NREG * IDX_W{1'b0}};
      tbl_qk_key_q  <= {NREG * KEY_W{1'b0}};
      tbl_checked_q <= {ENTRIES{1'b0}};
    end else begin
      tbl_qk_new_q  <= tbl_qk_valid & tbl_qk_new;
      tbl_qk_idx_q  <= tbl_qk_idx;
      tbl_qk_key_q  <= tbl_qk_key;
      tbl_checked_q <= tbl_checked_next;
    end
  end

  // quarantine, upstream table only
  generate
    if (QUAR != 0) begin : g_quar
      reg [NLK*IDX_W-1:0] late_idx;
      reg [  ENTRIES-1:0] key_match[0:NREG-1];
      reg [     NREG-1:0] hold_q;

      always @* begin
        for (p = 0; p < NLK; p = p + 1) late_idx[p*IDX_W+:IDX_W] = tbl_lk_idx[p*IDX_W+:IDX_W];
      end

      cs_ort_quar #(
          .ENTRIES(ENTRIES),
          .IDX_W  (IDX_W),
          .NLK    (NLK),
          .TICK   (QUAR_TICK)
      ) u_quar (
          .clk            (clk),
          .rst_n          (rst_n),
          .quar_keyed     (tbl_keyv_q),
          .quar_mark_valid(tbl_cp_valid),
          .quar_mark_idx  (tbl_cp_idx),
          .quar_late_valid(tbl_lk_late),
          .quar_late_idx  (late_idx),
          .quar_retire    (tbl_close_retire),
          .quar_free      (tbl_rollback | tbl_supersede),
          .quar_vec       (tbl_quar),
          .quar_copy      (tbl_copy),
          .quar_start     (tbl_quar_start),
          .quar_release   (tbl_quar_release)
      );

      // A requester that reuses the key of a live upstream entry has given
      // that request up (a reset or a Completion Timeout), so the new request
      // supersedes the entry. A locked entry holds the request until its
      // completion closes, one that owes copies or is quarantined until they
      // are answered, and the entry of a request checked earlier until that
      // request is keyed.
      reg [   ENTRIES-1:0] key_eq      [0:NREG-1];
      reg [      NREG-1:0] key_busy;
      reg [      NREG-1:0] key_live;
      reg [NREG*IDX_W-1:0] live_idx;
      reg [      NREG-1:0] sup_valid_q;
      reg [NREG*IDX_W-1:0] sup_idx_q;
      reg [      NREG-1:0] sup_cancel;
      reg [   ENTRIES-1:0] sup_next    [0:NREG-1];
      reg [   ENTRIES-1:0] sup_vec_q   [0:NREG-1];
      reg [   ENTRIES-1:0] sup_live    [0:NREG-1];
      reg [   ENTRIES-1:0] sup_any;
      reg [      NREG-1:0] sup_down0;
      reg [      NREG-1:0] sup_down1;
      reg [           2:0] walk_seen_q;
      reg [   ENTRIES-1:0] key_stays;

      // Nothing is superseded while a failover walk runs and for three cycles
      // after it, because an entry that the walk re-issues counts its copy
      // only three cycles after the walk took it.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) walk_seen_q <= 3'd0;
        else walk_seen_q <= {walk_seen_q[1:0], tbl_walk_en};
      end

      always @* begin
        key_stays = tbl_checked_q |
            (tbl_keyv_q & (tbl_quar | tbl_copy | tbl_lock_q | {ENTRIES{|walk_seen_q}}));
      end

      always @* begin
        live_idx = {NREG * IDX_W{1'b0}};
        for (r = 0; r < NREG; r = r + 1) begin
          key_busy[r] = tbl_qk_near[r];
          key_live[r] = 1'b0;
          for (i = 0; i < ENTRIES; i = i + 1) begin
            key_match[r][i] = tbl_key_q[i] == tbl_qk_key[r*KEY_W+:KEY_W];
            key_eq[r][i] = tbl_keyv_q[i] && key_match[r][i];
            if (key_match[r][i] && key_stays[i]) key_busy[r] = 1'b1;
            if (key_eq[r][i] && !tbl_quar[i]) begin
              key_live[r] = 1'b1;
              live_idx[r*IDX_W+:IDX_W] = live_idx[r*IDX_W+:IDX_W] | i[IDX_W-1:0];
            end
          end
        end
      end

      always @* begin
        for (r = 0; r < NREG; r = r + 1) begin
          sup_next[r] = {ENTRIES{1'b0}};
          if (tbl_qk_valid[r] && !key_busy[r]) sup_next[r] = key_eq[r] & ~tbl_quar;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hold_q      <= {NREG{1'b0}};
          sup_valid_q <= {NREG{1'b0}};
          sup_idx_q   <= {NREG * IDX_W{1'b0}};
          for (r = 0; r < NREG; r = r + 1) sup_vec_q[r] <= {ENTRIES{1'b0}};
        end else begin
          hold_q      <= key_busy & tbl_qk_valid;
          sup_valid_q <= key_live & ~key_busy & tbl_qk_valid;
          sup_idx_q   <= live_idx;
          for (r = 0; r < NREG; r = r + 1) sup_vec_q[r] <= sup_next[r];
        end
      end

      // An entry that a lookup locked meanwhile is kept and the request held.
      // The supersede is kept as a registered vector, because a decode of the
      // index lies on the compare path of the lookups and on the count.
      always @* begin
        sup_any = {ENTRIES{1'b0}};
        for (r = 0; r < NREG; r = r + 1) begin
          sup_live[r] = sup_vec_q[r] & tbl_keyv_q & ~tbl_quar & ~tbl_lock_q;
          sup_cancel[r] = ~|sup_live[r];
          sup_any = sup_any | sup_live[r];
          sup_down0[r] = |(sup_live[r] & ~tbl_path_q);
          sup_down1[r] = |(sup_live[r] & tbl_path_q);
        end
      end

      assign tbl_qk_hold   = hold_q | (sup_valid_q & sup_cancel);
      assign tbl_supersede = sup_any;
      assign tbl_sup_valid = sup_valid_q & ~sup_cancel;
      assign tbl_sup_down  = {sup_down1, sup_down0};
      assign tbl_sup_idx   = sup_idx_q;
    end else begin : g_no_quar
      // a request whose key is live or checked in a slot table waits until
      // that entry is answered, because both requests are owed their
      // completions
      wire [ENTRIES-1:0] key_known = tbl_keyv_q | tbl_checked_q;
      reg  [   NREG-1:0] key_match;
      reg  [   NREG-1:0] hold_q;

      always @* begin
        for (r = 0; r < NREG; r = r + 1) begin
          key_match[r] = tbl_qk_near[r];
          for (i = 0; i < ENTRIES; i = i + 1) begin
            if (key_known[i] && tbl_key_q[i] == tbl_qk_key[r*KEY_W+:KEY_W]) key_match[r] = 1'b1;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) hold_q <= {NREG{1'b0}};
        else hold_q <= key_match & tbl_qk_valid;
      end

      assign tbl_quar = {ENTRIES{1'b0}};
      assign tbl_copy = {ENTRIES{1'b0}};
      assign tbl_quar_start = {ENTRIES{1'b0}};
      assign tbl_quar_release = {ENTRIES{1'b0}};
      assign tbl_qk_hold = hold_q;
      assign tbl_supersede = {ENTRIES{1'b0}};
      assign tbl_sup_valid = {NREG{1'b0}};
      assign tbl_sup_down = {2 * NREG{1'b0}};
      assign tbl_sup_idx = {NREG * IDX_W{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_occ_q  <= {ENTRIES{1'b0}};
      tbl_held_q <= HELD_RESET;
      tbl_keyv_q <= {ENTRIES{1'b0}};
      tbl_lock_q <= {ENTRIES{1'b0}};
      tbl_path_q <= {ENTRIES{1'b0}};
    end else begin
      tbl_lock_q <= (tbl_lock_q & ~tbl_close_vec) | tbl_grant_vec;
      tbl_occ_q  <= tbl_occ_q & ~tbl_retire_vec;
      tbl_keyv_q <= tbl_keyv_q & ~tbl_retire_vec;
      for (r = 0; r < NREG; r = r + 1) begin
        if (tbl_pick_valid[r]) tbl_held_q[tbl_pick_idx[r*IDX_W+:IDX_W]] <= 1'b1;
        if (tbl_rsv_take[r]) begin
          tbl_held_q[tbl_rsv_head[r*IDX_W+:IDX_W]] <= 1'b0;
          tbl_occ_q[tbl_rsv_head[r*IDX_W+:IDX_W]]  <= 1'b1;
          tbl_path_q[tbl_rsv_head[r*IDX_W+:IDX_W]] <= (r != 0);
        end
        if (tbl_key_valid[r]) tbl_keyv_q[tbl_key_idx[r*IDX_W+:IDX_W]] <= 1'b1;
      end
      if (tbl_rw_apply) tbl_path_q[tbl_rw_idx_q] <= tbl_rw_path_q;
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NCL; c = c + 1) begin
      if (tbl_cl_valid[c] && tbl_cl_good[c] && !tbl_cl_last[c])
        tbl_rem_q[tbl_cl_idx[c*IDX_W+:IDX_W]] <= tbl_cl_bcnt[c*BCNT_W+:BCNT_W];
    end
    for (r = 0; r < NREG; r = r + 1) begin
      if (tbl_qk_new_q[r]) tbl_key_q[tbl_qk_idx_q[r*IDX_W+:IDX_W]] <= tbl_qk_key_q[r*KEY_W+:KEY_W];
    end
    for (r = 0; r < NREG; r = r + 1) begin
      if (tbl_key_valid[r]) begin
        tbl_key_q[tbl_key_idx[r*IDX_W+:IDX_W]] <= cs_ort_req_key(tbl_key_hdr[r*HDR_W+:HDR_W]);
        tbl_rem_q[tbl_key_idx[r*IDX_W+:IDX_W]] <= cs_ort_req_bcnt(tbl_key_hdr[r*HDR_W+:HDR_W]);
      end
    end
  end

  // entries carried per path
  localparam integer MAX_UP = NREG + 1;
  localparam integer MAX_DOWN = 2 * NREG + NCL + 1;
  localparam integer STEP_W = $clog2(MAX_UP + MAX_DOWN + 1);

  reg [STEP_W-1:0] tbl_count_up  [0:1];
  reg [STEP_W-1:0] tbl_count_down[0:1];
  reg [STEP_W-1:0] tbl_count_step[0:1];
  reg [ CNT_W-1:0] tbl_count_next[0:1];
  reg [ CNT_W-1:0] tbl_count_cand[0:1] [0:MAX_UP+MAX_DOWN];

  always @* begin
    for (r = 0; r < 2; r = r + 1) begin
      for (c = 0; c <= MAX_UP + MAX_DOWN; c = c + 1) begin
        tbl_count_cand[r][c] = tbl_count_q[r] + c[CNT_W-1:0] - MAX_DOWN[CNT_W-1:0];
      end
    end
  end

  // An entry leaves its path once, whatever meets it in the cycle. A
  // rollback, a supersede and a last good close of one entry count as one,
  // and a rewrite of an entry that leaves or is quarantined is dropped.
  always @* begin
    for (r = 0; r < NREG; r = r + 1) begin
      tbl_free_counted[r] = 1'b1;
      for (q = 0; q < r; q = q + 1) begin
        if (tbl_free_valid_q[q] && tbl_free_idx_q[q*IDX_W+:IDX_W] == tbl_free_idx_q[r*IDX_W+:IDX_W])
          tbl_free_counted[r] = 1'b0;
      end
      tbl_free_down[0][r] = tbl_free_counted[r] &&
          |(tbl_free_vec_q[r] & tbl_occ_q & ~tbl_quar & ~tbl_path_q);
      tbl_free_down[1][r] = tbl_free_counted[r] &&
          |(tbl_free_vec_q[r] & tbl_occ_q & ~tbl_quar & tbl_path_q);
    end
    for (r = 0; r < NREG; r = r + 1) begin
      tbl_sup_counted[r] = tbl_sup_valid[r];
      for (q = 0; q < NREG; q = q + 1) begin
        if (tbl_free_valid_q[q] && tbl_free_idx_q[q*IDX_W+:IDX_W] == tbl_sup_idx[r*IDX_W+:IDX_W])
          tbl_sup_counted[r] = 1'b0;
        if (q < r && tbl_sup_valid[q] && tbl_sup_idx[q*IDX_W+:IDX_W] == tbl_sup_idx[r*IDX_W+:IDX_W])
          tbl_sup_counted[r] = 1'b0;
      end
    end
    for (c = 0; c < NCL; c = c + 1) begin
      tbl_cl_counted[c] = tbl_cl_valid[c] && tbl_cl_good[c] && tbl_cl_last[c];
      for (r = 0; r < NREG; r = r + 1) begin
        if (tbl_free_valid_q[r] && tbl_free_idx_q[r*IDX_W+:IDX_W] == tbl_cl_idx[c*IDX_W+:IDX_W])
          tbl_cl_counted[c] = 1'b0;
        if (tbl_sup_valid[r] && tbl_sup_idx[r*IDX_W+:IDX_W] == tbl_cl_idx[c*IDX_W+:IDX_W])
          tbl_cl_counted[c] = 1'b0;
      end
      for (q = 0; q < c; q = q + 1) begin
        if (tbl_cl_valid[q] && tbl_cl_good[q] && tbl_cl_last[q] &&
            tbl_cl_idx[q*IDX_W+:IDX_W] == tbl_cl_idx[c*IDX_W+:IDX_W])
          tbl_cl_counted[c] = 1'b0;
      end
    end
    tbl_rw_leave = 1'b0;
    for (r = 0; r < NREG; r = r + 1) begin
      if (tbl_free_valid_q[r] && tbl_free_idx_q[r*IDX_W+:IDX_W] == tbl_rw_idx_q)
        tbl_rw_leave = 1'b1;
      if (tbl_sup_valid[r] && tbl_sup_idx[r*IDX_W+:IDX_W] == tbl_rw_idx_q) tbl_rw_leave = 1'b1;
    end
    for (c = 0; c < NCL; c = c + 1) begin
      if (tbl_cl_valid[c] && tbl_cl_good[c] && tbl_cl_last[c] &&
          tbl_cl_idx[c*IDX_W+:IDX_W] == tbl_rw_idx_q)
        tbl_rw_leave = 1'b1;
    end
    tbl_rw_apply = tbl_rw_valid_q && tbl_occ_q[tbl_rw_idx_q] && !tbl_quar[tbl_rw_idx_q] &&
        tbl_path_q[tbl_rw_idx_q] != tbl_rw_path_q && !tbl_rw_leave;
  end

  always @* begin
    for (r = 0; r < 2; r = r + 1) begin
      tbl_count_up[r]   = {STEP_W{1'b0}};
      tbl_count_down[r] = {STEP_W{1'b0}};
    end
    for (r = 0; r < NREG; r = r + 1) begin
      if (tbl_rsv_take[r]) tbl_count_up[r] = tbl_count_up[r] + 1'b1;
      if (tbl_free_down[0][r]) tbl_count_down[0] = tbl_count_down[0] + 1'b1;
      if (tbl_free_down[1][r]) tbl_count_down[1] = tbl_count_down[1] + 1'b1;
      if (tbl_sup_counted[r] && tbl_sup_down[r]) tbl_count_down[0] = tbl_count_down[0] + 1'b1;
      if (tbl_sup_counted[r] && tbl_sup_down[NREG+r]) tbl_count_down[1] = tbl_count_down[1] + 1'b1;
    end
    for (c = 0; c < NCL; c = c + 1) begin
      if (tbl_cl_counted[c]) begin
        if (tbl_path_q[tbl_cl_idx[c*IDX_W+:IDX_W]]) tbl_count_down[1] = tbl_count_down[1] + 1'b1;
        else tbl_count_down[0] = tbl_count_down[0] + 1'b1;
      end
    end
    if (tbl_rw_apply) begin
      if (tbl_rw_path_q) begin
        tbl_count_up[1]   = tbl_count_up[1] + 1'b1;
        tbl_count_down[0] = tbl_count_down[0] + 1'b1;
      end else begin
        tbl_count_up[0]   = tbl_count_up[0] + 1'b1;
        tbl_count_down[1] = tbl_count_down[1] + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_free_valid_q <= {NREG{1'b0}};
      tbl_free_idx_q   <= {NREG * IDX_W{1'b0}};
      tbl_rw_valid_q   <= 1'b0;
      tbl_rw_idx_q     <= {IDX_W{1'b0}};
      tbl_rw_path_q    <= 1'b0;
    end else begin
      tbl_free_valid_q <= tbl_free_valid;
      tbl_free_idx_q   <= tbl_free_idx;
      tbl_rw_valid_q   <= tbl_rw_valid;
      tbl_rw_idx_q     <= tbl_rw_idx;
      tbl_rw_path_q    <= tbl_rw_path;
    end
  end

  // A rollback is decoded at the port, because a decode of the registered
  // index and the path compare behind it did not meet 2.5 ns.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (r = 0; r < NREG; r = r + 1) tbl_free_vec_q[r] <= {ENTRIES{1'b0}};
    end else begin
      for (r = 0; r < NREG; r = r + 1) begin
        tbl_free_vec_q[r] <= {ENTRIES{1'b0}};
        if (tbl_free_valid[r]) tbl_free_vec_q[r][tbl_free_idx[r*IDX_W+:IDX_W]] <= 1'b1;
      end
    end
  end

  // The closes arrive late in the cycle, so every possible new count is
  // formed from the register alone and the step picks one by an AND-OR. A
  // multiplexer here is merged back into one adder after the step.
  always @* begin
    for (r = 0; r < 2; r = r + 1) begin
      tbl_count_step[r] = MAX_DOWN[STEP_W-1:0] + tbl_count_up[r] - tbl_count_down[r];
      tbl_count_next[r] = {CNT_W{1'b0}};
      for (c = 0; c <= MAX_UP + MAX_DOWN; c = c + 1) begin
        tbl_count_next[r] = tbl_count_next[r] |
            ({CNT_W{tbl_count_step[r] == c[STEP_W-1:0]}} & tbl_count_cand[r][c]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_count_q[0] <= {CNT_W{1'b0}};
      tbl_count_q[1] <= {CNT_W{1'b0}};
    end else begin
      tbl_count_q[0] <= tbl_count_next[0];
      tbl_count_q[1] <= tbl_count_next[1];
    end
  end

  assign tbl_path_count = {tbl_count_q[1], tbl_count_q[0]};

  // An entry whose request was sent on a link that is still up, or that was
  // written off, is not walked. A DL-down clears the entries of its path, so a
  // path that came back while both were down walks only what its old link
  // carried, never the re-issues moved onto it or its new requests. A write-off
  // is the request's answer, so its entry is never walked again, whatever
  // happens to its path.
  reg [ENTRIES-1:0] tbl_sent_q;
  reg [ENTRIES-1:0] tbl_written_off_q;
  reg [1:0] tbl_up_q;
  reg tbl_wo_valid_q;
  reg [IDX_W-1:0] tbl_wo_idx_q;
  wire [1:0] tbl_down = tbl_up_q & ~tbl_path_up;
  wire [ENTRIES-1:0] tbl_sent_lost = ((~tbl_path_q & {ENTRIES{tbl_down[0]}}) |
      (tbl_path_q & {ENTRIES{tbl_down[1]}})) & ~tbl_written_off_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_sent_q        <= {ENTRIES{1'b0}};
      tbl_written_off_q <= {ENTRIES{1'b0}};
      tbl_up_q          <= 2'b00;
      tbl_wo_valid_q    <= 1'b0;
      tbl_wo_idx_q      <= {IDX_W{1'b0}};
    end else begin
      tbl_up_q       <= tbl_path_up;
      tbl_wo_valid_q <= tbl_cp_valid && !tbl_rw_valid;
      tbl_wo_idx_q   <= tbl_cp_idx;
      tbl_sent_q     <= tbl_sent_q & ~tbl_sent_lost;
      if (tbl_wo_valid_q) begin
        tbl_sent_q[tbl_wo_idx_q]        <= 1'b1;
        tbl_written_off_q[tbl_wo_idx_q] <= 1'b1;
      end
      if (tbl_rw_valid_q) tbl_sent_q[tbl_rw_idx_q] <= tbl_path_up[tbl_rw_path_q];
      for (r = 0; r < NREG; r = r + 1) begin
        if (tbl_rsv_take[r]) begin
          tbl_sent_q[tbl_rsv_head[r*IDX_W+:IDX_W]]        <= tbl_path_up[r!=0];
          tbl_written_off_q[tbl_rsv_head[r*IDX_W+:IDX_W]] <= 1'b0;
        end
      end
    end
  end

  // walk over the entries of one path
  assign tbl_walk_cand = tbl_keyv_q & ~tbl_quar & ~tbl_sent_q & ~(tbl_path_q ^ {ENTRIES{tbl_walk_path_q}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_walk_reg_q  <= {REG_W{1'b0}};
      tbl_walk_path_q <= 1'b0;
    end else begin
      if (tbl_walk_rd_en) tbl_walk_reg_q <= tbl_walk_rd_idx[IDX_W-1-:REG_W];
      tbl_walk_path_q <= tbl_walk_path;
    end
  end

  assign tbl_walk_row = (NREG > 1) ? tbl_ram_rd_data[tbl_walk_reg_q] : tbl_ram_rd_data[0];

  // an entry is still due its re-issue while it is keyed on the walked path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_chk_live <= {NCHK{1'b0}};
      tbl_chk_rem  <= {NCHK * BCNT_W{1'b0}};
    end else begin
      for (c = 0; c < NCHK; c = c + 1) begin
        tbl_chk_live[c] <= tbl_walk_cand[tbl_chk_idx[c*IDX_W+:IDX_W]] &&
            !tbl_retire_vec[tbl_chk_idx[c*IDX_W+:IDX_W]];
        tbl_chk_rem[c*BCNT_W+:BCNT_W] <= tbl_rem_q[tbl_chk_idx[c*IDX_W+:IDX_W]];
      end
    end
  end

  cs_ort_walk #(
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W),
      .HDR_W  (HDR_W),
      .CHECK_W(CHECK_W),
      .KEY_W  (KEY_W),
      .KIND_W (KIND_W),
      .REM_W  (BCNT_W),
      .DEPTH  (CS_ORT_WALK_DEPTH)
  ) u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .walk_en    (tbl_walk_en),
      .walk_cand  (tbl_walk_cand),
      .walk_rd_en (tbl_walk_rd_en),
      .walk_rd_idx(tbl_walk_rd_idx),
      .walk_rd_rem(tbl_rem_q[tbl_walk_rd_idx]),
      .walk_rd_key(tbl_key_q[tbl_walk_rd_idx]),
      .walk_rd_row(tbl_walk_row),
      .walk_valid (tbl_walk_valid),
      .walk_ready (tbl_walk_ready),
      .walk_idx   (tbl_walk_idx),
      .walk_hdr   (tbl_walk_hdr),
      .walk_kind  (tbl_walk_kind),
      .walk_bad   (tbl_walk_bad),
      .walk_rem   (tbl_walk_rem),
      .walk_sbe   (tbl_walk_sbe),
      .walk_dbe   (tbl_walk_dbe),
      .walk_idle  (tbl_walk_idle)
  );

endmodule
