module cs_ort_tbl_chk #(
    parameter integer ENTRIES = 128,
    parameter integer IDX_W = 7,
    parameter integer NREG = 1,
    parameter integer NCL = 1,
    parameter integer PATH_MAX = 512,
    parameter integer CNT_W = 11
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [   ENTRIES-1:0] occ,
    input logic [   ENTRIES-1:0] keyv,
    input logic [   ENTRIES-1:0] lock,
    input logic [   ENTRIES-1:0] path,
    input logic [   ENTRIES-1:0] quar,
    input logic [      NREG-1:0] rsv_ok,
    input logic [NREG*IDX_W-1:0] rsv_idx,
    input logic [      NREG-1:0] rsv_valid,
    input logic [      NREG-1:0] key_valid,
    input logic [NREG*IDX_W-1:0] key_idx,
    input logic [       NCL-1:0] cl_valid,
    input logic [ NCL*IDX_W-1:0] cl_idx,
    input logic [   2*CNT_W-1:0] path_count,
    input logic                  walk_valid,
    input logic                  walk_ready,
    input logic [     IDX_W-1:0] walk_idx,
    input logic                  walk_bad,
    input logic                  walk_sbe,
    input logic                  walk_dbe,
    input logic                  walk_en
);

  // checks start one clock edge after an edge that saw the reset low. By then
  // the random initial state is gone even where the simulator sampled it in
  // the time step that applied the reset.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // an entry is never locked unless its key is written
  a_lock_keyed :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) (lock & ~keyv) == '0);

  a_key_occ :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) (keyv & ~occ) == '0);

  // a quarantined entry keeps its key and is never locked
  a_quar_keyed :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) (quar & ~keyv) == '0);

  a_quar_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) (quar & lock) == '0);

  // carried entries per path stay within the limit and match the bitmap,
  // quarantined entries not counted
  a_path0_max :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) path_count[0+:CNT_W] <= CNT_W'(PATH_MAX));

  a_path1_max :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) path_count[CNT_W+:CNT_W] <= CNT_W'(PATH_MAX));

  a_path0_count :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) path_count[0+:CNT_W] == $countones(
      occ & ~path & ~quar
  ));

  a_path1_count :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) path_count[CNT_W+:CNT_W] == $countones(
      occ & path & ~quar
  ));

  genvar g;
  generate
    for (g = 0; g < NREG; g = g + 1) begin : g_region
      // no entry is reserved twice
      a_rsv_free :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          rsv_ok[g] |-> !occ[rsv_idx[g*IDX_W+:IDX_W]]);

      a_rsv_ok :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) rsv_valid[g] |-> rsv_ok[g]);

      a_rsv_taken :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) rsv_valid[g] |=> occ[$past(
          rsv_idx[g*IDX_W+:IDX_W]
      )]);

      a_key_reserved :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          key_valid[g] |-> occ[key_idx[g*IDX_W+:IDX_W]] && !keyv[key_idx[g*IDX_W+:IDX_W]]);
    end
    for (g = 0; g < NCL; g = g + 1) begin : g_close
      a_close_locked :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          cl_valid[g] |-> lock[cl_idx[g*IDX_W+:IDX_W]]);
    end
  endgenerate

  // a walk response holds until taken
  a_walk_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
      walk_valid && !walk_ready && walk_en |=> walk_en |-> walk_valid && $stable(
      walk_idx
  ) && $stable(
      walk_bad
  ));

  // a row event belongs to the response that the walk has just presented
  a_row_event_one :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) !(walk_sbe && walk_dbe));

  a_row_sbe_good :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
      walk_sbe && walk_en |-> walk_valid && !walk_bad);

  a_row_dbe_bad :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
      walk_dbe && walk_en |-> walk_valid && walk_bad);

endmodule

module cs_ort_chk #(
    parameter integer NUM_SLOTS = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [       NUM_SLOTS+1:0] ing_ort_lk_valid,
    input logic [ (NUM_SLOTS+2)*4-1:0] ing_ort_lk_tbl,
    input logic [ (NUM_SLOTS+2)*4-1:0] ing_ort_cl_tbl,
    input logic [       NUM_SLOTS+1:0] ort_ing_lk_done,
    input logic [       NUM_SLOTS+1:0] ort_ing_lk_hit,
    input logic [       NUM_SLOTS+1:0] ort_ing_lk_wait,
    input logic [       NUM_SLOTS+1:0] ort_ing_lk_last,
    input logic [       NUM_SLOTS+1:0] ing_ort_cl_valid,
    input logic [(NUM_SLOTS+2)*10-1:0] ing_ort_cl_idx,
    input logic [       NUM_SLOTS+1:0] ort_ing_cl_void,
    input logic [       NUM_SLOTS+1:0] pend_empty,
    input logic [       NUM_SLOTS+1:0] cl_valid,
    input logic [       NUM_SLOTS+1:0] cl_good,
    input logic [(NUM_SLOTS+2)*10-1:0] cl_idx,
    input logic [       NUM_SLOTS+1:0] lk_valid_p1,
    input logic [       NUM_SLOTS+1:0] dec_block,
    input logic [                 1:0] xw_wait,
    input logic [                 1:0] lk_retry_p1,
    input logic [                 1:0] lk_look_p1,
    input logic [                 1:0] ing_ort_park_room,
    input logic [                 1:0] ort_ing_lk_park
);

  // checks start one clock edge after an edge that saw the reset low. By then
  // the random initial state is gone even where the simulator sampled it in
  // the time step that applied the reset.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  genvar g;
  generate
    for (g = 0; g < NUM_SLOTS + 2; g = g + 1) begin : g_port
      // the ingress names the table of its own port
      localparam logic [3:0] TABLE = (g < 2) ? 4'd0 : 4'(g - 1);

      a_lookup_table :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          ing_ort_lk_valid[g] |-> ing_ort_lk_tbl[g*4+:4] == TABLE);

      a_close_table :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          ing_ort_cl_valid[g] |-> ing_ort_cl_tbl[g*4+:4] == TABLE);

      // answers come two cycles after the lookup
      a_latency :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          ing_ort_lk_valid[g] |-> ##2 ort_ing_lk_done[g]);

      a_done_after_valid :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) ort_ing_lk_done[g] |-> $past(
          ing_ort_lk_valid[g], 2
      ));

      a_hit_wait :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          !(ort_ing_lk_hit[g] && ort_ing_lk_wait[g]));

      a_answer_done :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          (ort_ing_lk_hit[g] || ort_ing_lk_wait[g] || ort_ing_lk_last[g]) |-> ort_ing_lk_done[g]);

      // every close belongs to an answered completion, and names its entry
      a_close_answered :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen)) ing_ort_cl_valid[g] |-> !pend_empty[g]);

      a_close_idx :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          cl_valid[g] |-> ing_ort_cl_idx[g*10+:10] == cl_idx[g*10+:10]);

      // a voided hold closes without good, whatever the ingress flags
      a_void_bad :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          cl_valid[g] && ort_ing_cl_void[g] |-> !cl_good[g]);

      a_last_hit :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          ort_ing_lk_last[g] |-> ort_ing_lk_hit[g]);
    end

    for (g = 0; g < 2; g = g + 1) begin : g_peer
      // a later part that waits for a park slot is told so with the wait
      a_xwait_answer :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          xw_wait[g] |=> ort_ing_lk_wait[g] && ort_ing_lk_park[g]);

      // a lookup that its ingress gives up is stale or forced to wait
      a_given_up :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          lk_valid_p1[g] && !lk_look_p1[g] |=> !ort_ing_lk_hit[g] && !ort_ing_lk_park[g]);

      // A park answer takes no hold. A new part is parked only into room that
      // the ingress reported in its compare cycle, and never right after
      // another new part was parked.
      logic answer_new_q;
      logic room_q;
      logic parked_new_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          answer_new_q <= 1'b0;
          room_q       <= 1'b0;
          parked_new_q <= 1'b0;
        end else begin
          answer_new_q <= lk_valid_p1[g] && !lk_retry_p1[g];
          room_q       <= ing_ort_park_room[g];
          parked_new_q <= ort_ing_lk_park[g] && !ort_ing_lk_wait[g] && answer_new_q;
        end
      end

      a_park_alone :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          ort_ing_lk_park[g] |-> ort_ing_lk_done[g] && !ort_ing_lk_hit[g]);

      a_park_room :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          ort_ing_lk_park[g] && !ort_ing_lk_wait[g] && answer_new_q |-> room_q && !parked_new_q);
    end
  endgenerate

endmodule

bind cs_ort_tbl cs_ort_tbl_chk #(
    .ENTRIES (ENTRIES),
    .IDX_W   (IDX_W),
    .NREG    (NREG),
    .NCL     (NCL),
    .PATH_MAX(PATH_MAX),
    .CNT_W   (CNT_W)
) u_cs_ort_tbl_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .occ       (tbl_occ_q),
    .keyv      (tbl_keyv_q),
    .lock      (tbl_lock_q),
    .path      (tbl_path_q),
    .quar      (tbl_quar),
    .rsv_ok    (tbl_rsv_ok),
    .rsv_idx   (tbl_rsv_idx),
    .rsv_valid (tbl_rsv_valid),
    .key_valid (tbl_key_valid),
    .key_idx   (tbl_key_idx),
    .cl_valid  (tbl_cl_valid),
    .cl_idx    (tbl_cl_idx),
    .path_count(tbl_path_count),
    .walk_valid(tbl_walk_valid),
    .walk_ready(tbl_walk_ready),
    .walk_idx  (tbl_walk_idx),
    .walk_bad  (tbl_walk_bad),
    .walk_sbe  (tbl_walk_sbe),
    .walk_dbe  (tbl_walk_dbe),
    .walk_en   (tbl_walk_en)
);

bind cs_ort cs_ort_chk #(
    .NUM_SLOTS(NUM_SLOTS)
) u_cs_ort_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ing_ort_lk_valid(ing_ort_lk_valid),
    .ing_ort_lk_tbl  (ing_ort_lk_tbl),
    .ing_ort_cl_tbl  (ing_ort_cl_tbl),
    .ort_ing_lk_done (ort_ing_lk_done),
    .ort_ing_lk_hit  (ort_ing_lk_hit),
    .ort_ing_lk_wait (ort_ing_lk_wait),
    .ort_ing_lk_last (ort_ing_lk_last),
    .ing_ort_cl_valid(ing_ort_cl_valid),
    .ing_ort_cl_idx  (ing_ort_cl_idx),
    .ort_ing_cl_void (ort_ing_cl_void),
    .pend_empty      (pend_empty),
    .cl_valid        (cl_valid),
    .cl_good         (cl_good),
    .cl_idx          (cl_idx),
    .lk_valid_p1     (lk_valid_p1),
    .dec_block       (dec_block),
    .xw_wait         (xw_wait),
    .lk_retry_p1     (lk_retry_p1),
    .lk_look_p1      (lk_look_p1),
    .ing_ort_park_room(ing_ort_park_room),
    .ort_ing_lk_park (ort_ing_lk_park)
);

module cs_ort_ord_chk #(
    parameter integer ENTRIES = 256,
    parameter integer IDX_W   = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          1:0] ord_link_taken,
    input logic [          1:0] ord_link_cpl,
    input logic [  2*IDX_W-1:0] ord_link_idx,
    input logic [2*ENTRIES-1:0] ord_marks
);

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ing
      // a descriptor entry is linked again only after its completion left,
      // so no mark outlives its descriptor and holds a key back for ever
      a_link_unmarked :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          ord_link_taken[g] && ord_link_cpl[g] |-> !ord_marks[g*ENTRIES+ord_link_idx[g*IDX_W+:IDX_W]]);
    end
  endgenerate

endmodule

bind cs_ort_ord cs_ort_ord_chk #(
    .ENTRIES(ENTRIES),
    .IDX_W  (IDX_W)
) u_cs_ort_ord_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ord_link_taken(ord_link_taken),
    .ord_link_cpl  (ord_link_cpl),
    .ord_link_idx  (ord_link_idx),
    .ord_marks     (ord_marks)
);

module cs_ort_tbl_lock_chk #(
    parameter integer ENTRIES = 128,
    parameter integer IDX_W = 7,
    parameter integer NREG = 1,
    parameter integer NLK = 1,
    parameter integer NCL = 1,
    parameter integer KEY_W = 26
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [  ENTRIES-1:0] tbl_occ_q,
    input logic [  ENTRIES-1:0] tbl_keyv_q,
    input logic [  ENTRIES-1:0] tbl_checked_q,
    input logic [     NREG-1:0] tbl_key_valid,
    input logic [NREG*IDX_W-1:0] tbl_key_idx,
    input logic [  ENTRIES-1:0] tbl_lock_q,
    input logic [  ENTRIES-1:0] tbl_quar,
    input logic [  ENTRIES-1:0] tbl_retire_vec,
    input logic [  ENTRIES-1:0] tbl_rollback,
    input logic [  ENTRIES-1:0] tbl_close_retire,
    input logic [  ENTRIES-1:0] tbl_supersede,
    input logic [  ENTRIES-1:0] tbl_match       [0:NLK-1],
    input logic [      NLK-1:0] tbl_lk_valid,
    input logic [      NLK-1:0] tbl_lk_hit,
    input logic [      NLK-1:0] tbl_lk_locked,
    input logic [      NLK-1:0] tbl_lk_taken,
    input logic [      NLK-1:0] tbl_lk_quar,
    input logic [      NLK-1:0] tbl_lk_yield,
    input logic [      NLK-1:0] tbl_lk_above,
    input logic [NLK*IDX_W-1:0] tbl_lk_idx,
    input logic [NLK*KEY_W-1:0] tbl_lk_key,
    input logic [      NCL-1:0] tbl_cl_valid,
    input logic [      NCL-1:0] tbl_cl_keep,
    input logic [NCL*IDX_W-1:0] tbl_cl_idx,
    input logic [    KEY_W-1:0] tbl_key_q  [0:ENTRIES-1]
);

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // an entry retires only while occupied, and by one event
  a_retire_occupied :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
      (tbl_retire_vec & ~tbl_occ_q) == '0 && (tbl_rollback & tbl_close_retire) == '0);

  // a superseded entry is neither locked nor closed
  a_supersede_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
      (tbl_supersede & (tbl_lock_q | tbl_close_retire | tbl_rollback)) == '0);

  // a checked entry is reserved and not yet keyed
  a_checked_open :
  assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
      (tbl_checked_q & ~(tbl_occ_q & ~tbl_keyv_q)) == '0);

  genvar r;
  generate
    for (r = 0; r < NREG; r = r + 1) begin : g_commit
      logic               keyed_q;
      logic [  IDX_W-1:0] keyed_idx_q;
      logic [ENTRIES-1:0] same_key;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) keyed_q <= 1'b0;
        else keyed_q <= tbl_key_valid[r];
      end

      always_ff @(posedge clk) keyed_idx_q <= tbl_key_idx[r*IDX_W+:IDX_W];

      always_comb begin
        for (int e = 0; e < ENTRIES; e++)
          same_key[e] = tbl_keyv_q[e] && !tbl_quar[e] && tbl_key_q[e] == tbl_key_q[keyed_idx_q];
      end

      // a request is keyed only while no other live entry of its table holds
      // its key
      a_key_unique :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          keyed_q && tbl_keyv_q[keyed_idx_q] |-> $countones(same_key) == 1);
    end
  endgenerate

  genvar p;
  generate
    for (p = 0; p < NLK; p = p + 1) begin : g_lookup
      wire [IDX_W-1:0] entry = tbl_lk_idx[p*IDX_W+:IDX_W];
      logic released;
      always_comb begin
        released = 1'b0;
        for (int c = 0; c < NCL; c++)
          if (tbl_cl_valid[c] && !tbl_cl_keep[c] && tbl_cl_idx[c*IDX_W+:IDX_W] == entry) released = 1'b1;
      end

      // a lookup that meets a locked entry not released in this cycle is
      // told so, and a live hit names a keyed entry with the completion's key
      a_locked_told :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          tbl_lk_hit[p] && tbl_lock_q[entry] && !released |-> tbl_lk_locked[p]);

      // a key names at most one live entry of the table
      a_key_single :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          tbl_lk_valid[p] |-> $countones(tbl_match[p]) <= 1);

      a_hit_keyed :
      assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
          tbl_lk_hit[p] && !tbl_lk_quar[p] |-> tbl_keyv_q[entry] && !tbl_quar[entry] &&
          tbl_key_q[entry] == tbl_lk_key[p*KEY_W+:KEY_W]);

      // a later peer part that cannot pass on the remaining count takes
      // nothing from the higher ports
      if (p > 0) begin : g_later
        a_taken_told :
        assert property (@(posedge clk) disable iff (!rst_n || !$sampled(reset_seen))
            tbl_lk_hit[p] && tbl_lk_hit[0] && !(tbl_lk_yield[0] && tbl_lk_above[0]) &&
            tbl_lk_idx[0+:IDX_W] == entry |-> tbl_lk_taken[p]);
      end
    end
  endgenerate

endmodule

bind cs_ort_tbl cs_ort_tbl_lock_chk #(
    .ENTRIES(ENTRIES),
    .IDX_W  (IDX_W),
    .NREG   (NREG),
    .NLK    (NLK),
    .NCL    (NCL),
    .KEY_W  (KEY_W)
) u_cs_ort_tbl_lock_chk (.*);
