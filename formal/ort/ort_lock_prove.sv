module ort_lock_prove (
    input logic         clk,
    input logic         rst_n,
    input logic         tbl_rsv_valid,
    input logic         tbl_key_valid,
    input logic [  4:0] tbl_key_idx,
    input logic [127:0] tbl_key_hdr,
    input logic         tbl_free_valid,
    input logic [  4:0] tbl_free_idx,
    input logic [  1:0] tbl_lk_valid,
    input logic [ 51:0] tbl_lk_key,
    input logic [ 25:0] tbl_lk_bcnt,
    input logic [  1:0] tbl_lk_any,
    input logic [  1:0] tbl_lk_yield,
    input logic [  1:0] tbl_lk_grant,
    input logic [  1:0] tbl_cl_valid,
    input logic [  9:0] tbl_cl_idx,
    input logic [  1:0] tbl_cl_good,
    input logic [ 25:0] tbl_cl_bcnt,
    input logic [  1:0] tbl_cl_last,
    input logic [  1:0] tbl_cl_keep,
    input logic [  1:0] grant_last
);

  localparam integer ENTRIES = 32;
  localparam integer IDX_W = 5;
  localparam integer KEY_W = 26;
  localparam integer BCNT_W = 13;

  logic [  1:0] tbl_lk_hit;
  logic [  1:0] tbl_lk_ok;
  logic [  1:0] tbl_lk_locked;
  logic [  1:0] tbl_lk_taken;
  logic [  1:0] tbl_lk_quar;
  logic [  1:0] tbl_lk_copy;
  logic [  1:0] tbl_lk_above;
  logic [  9:0] tbl_lk_idx;

  cs_ort_tbl #(
      .ENTRIES (ENTRIES),
      .IDX_W   (IDX_W),
      .NREG    (1),
      .NLK     (2),
      .NCL     (2),
      .PATH_MAX(ENTRIES),
      .HDR_W   (128),
      .KEY_W   (KEY_W),
      .BCNT_W  (BCNT_W),
      .CNT_W   (6),
      .OFFER_W (4),
      .NCHK    (1)
  ) u_tbl (
      .clk           (clk),
      .rst_n         (rst_n),
      .tbl_rsv_ok    (),
      .tbl_rsv_idx   (),
      .tbl_rsv_next  (),
      .tbl_rsv_avail (),
      .tbl_rsv_valid (tbl_rsv_valid),
      .tbl_key_valid (tbl_key_valid),
      .tbl_key_idx   (tbl_key_idx),
      .tbl_key_hdr   (tbl_key_hdr),
      .tbl_free_valid(tbl_free_valid),
      .tbl_free_idx  (tbl_free_idx),
      .tbl_lk_valid  (tbl_lk_valid),
      .tbl_lk_key    (tbl_lk_key),
      .tbl_lk_bcnt   (tbl_lk_bcnt),
      .tbl_lk_any    (tbl_lk_any),
      .tbl_lk_yield  (tbl_lk_yield),
      .tbl_lk_hit    (tbl_lk_hit),
      .tbl_lk_ok     (tbl_lk_ok),
      .tbl_lk_locked (tbl_lk_locked),
      .tbl_lk_taken  (tbl_lk_taken),
      .tbl_lk_quar   (tbl_lk_quar),
      .tbl_lk_copy   (tbl_lk_copy),
      .tbl_lk_above  (tbl_lk_above),
      .tbl_lk_path   (),
      .tbl_lk_late   (2'b00),
      .tbl_lk_idx    (tbl_lk_idx),
      .tbl_lk_grant  (tbl_lk_grant),
      .tbl_cl_valid  (tbl_cl_valid),
      .tbl_cl_idx    (tbl_cl_idx),
      .tbl_cl_good   (tbl_cl_good),
      .tbl_cl_keep   (tbl_cl_keep),
      .tbl_cl_bcnt   (tbl_cl_bcnt),
      .tbl_cl_last   (tbl_cl_last),
      .tbl_walk_en   (1'b0),
      .tbl_walk_path (1'b0),
      .tbl_walk_ready(1'b0),
      .tbl_walk_valid(),
      .tbl_walk_idx  (),
      .tbl_walk_hdr  (),
      .tbl_walk_kind (),
      .tbl_walk_bad  (),
      .tbl_walk_rem  (),
      .tbl_walk_sbe  (),
      .tbl_walk_dbe  (),
      .tbl_walk_idle (),
      .tbl_rw_valid  (1'b0),
      .tbl_rw_idx    ('0),
      .tbl_rw_path   (1'b0),
      .tbl_chk_idx   ('0),
      .tbl_chk_live  (),
      .tbl_chk_rem   (),
      .tbl_path_count(),
      .tbl_cp_valid  (1'b0),
      .tbl_cp_idx    ('0),
      .tbl_qk_valid  (1'b0),
      .tbl_qk_key    ('0),
      .tbl_qk_new    (1'b0),
      .tbl_qk_idx    ('0),
      .tbl_qk_hold   ()
  );

  // reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  wire [ENTRIES-1:0] occ = u_tbl.tbl_occ_q;
  wire [ENTRIES-1:0] keyv = u_tbl.tbl_keyv_q;
  wire [ENTRIES-1:0] lock = u_tbl.tbl_lock_q;
  wire [KEY_W-1:0] new_key = {tbl_key_hdr[48+:16], tbl_key_hdr[23], tbl_key_hdr[19], tbl_key_hdr[40+:8]};

  // hits held per close port and entry, as the pending queues of the
  // ingresses keep them
  logic [1:0] holds_q[2][ENTRIES];
  logic       last_q [2][ENTRIES];
  logic [IDX_W-1:0] freed_q;
  logic freed_valid_q;

  // The egress writes the key of an entry it reserved, unique among the
  // keyed entries, and rolls back only an entry reserved and not keyed, once.
  // Lookups are free. The decision stage grants a hit that another port has
  // not taken in the same cycle, on a locked entry only to the port that
  // holds it and only when its newest hold there is not the last part. Each
  // port closes only entries it holds, keeping the lock while it holds the
  // entry again, and only the newest hold closes as the last part.
  always_comb begin
    if (tbl_key_valid) begin
      assume (occ[tbl_key_idx] && !keyv[tbl_key_idx]);
      for (int i = 0; i < ENTRIES; i++) begin
        if (keyv[i]) assume (u_tbl.tbl_key_q[i] != new_key);
      end
    end
    if (tbl_free_valid) begin
      assume (occ[tbl_free_idx] && !keyv[tbl_free_idx]);
      assume (!(freed_valid_q && freed_q == tbl_free_idx));
      assume (!(tbl_key_valid && tbl_key_idx == tbl_free_idx));
    end
    if (tbl_key_valid && freed_valid_q) assume (tbl_key_idx != freed_q);
    for (int p = 0; p < 2; p++) begin
      if (tbl_lk_grant[p]) begin
        assume (tbl_lk_hit[p] && !tbl_lk_taken[p] && holds_q[p][tbl_lk_idx[p*IDX_W+:IDX_W]] != 2'd3);
        assume (!tbl_lk_locked[p] || holds_q[p][tbl_lk_idx[p*IDX_W+:IDX_W]] != 2'd0);
        if (holds_q[p][tbl_lk_idx[p*IDX_W+:IDX_W]] != 2'd0) assume (!last_q[p][tbl_lk_idx[p*IDX_W+:IDX_W]]);
        // a lookup that yields with a count above its own passes only on a
        // hold of its own port that does not close in this cycle
        if (tbl_lk_yield[p] && tbl_lk_above[p])
          assume (holds_q[p][tbl_lk_idx[p*IDX_W+:IDX_W]] >
                  {1'b0, tbl_cl_valid[p] && tbl_cl_idx[p*IDX_W+:IDX_W] == tbl_lk_idx[p*IDX_W+:IDX_W]});
      end
      if (tbl_cl_valid[p]) begin
        if (holds_q[p][tbl_cl_idx[p*IDX_W+:IDX_W]] > 2'd1) assume (!tbl_cl_last[p]);
        else assume (tbl_cl_last[p] == last_q[p][tbl_cl_idx[p*IDX_W+:IDX_W]]);
      end
      if (tbl_cl_valid[p]) assume (holds_q[p][tbl_cl_idx[p*IDX_W+:IDX_W]] != 2'd0);
      assume (tbl_cl_keep[p] == (holds_q[p][tbl_cl_idx[p*IDX_W+:IDX_W]] > 2'd1));
    end
    assume (!(tbl_cl_valid[0] && tbl_cl_valid[1] && tbl_cl_idx[4:0] == tbl_cl_idx[9:5]));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_valid_q <= 1'b0;
      freed_q <= '0;
      for (int c = 0; c < 2; c++)
        for (int i = 0; i < ENTRIES; i++) begin
          holds_q[c][i] <= 2'd0;
          last_q[c][i]  <= 1'b0;
        end
    end else begin
      freed_valid_q <= tbl_free_valid;
      freed_q <= tbl_free_idx;
      for (int c = 0; c < 2; c++) begin
        for (int i = 0; i < ENTRIES; i++) begin
          holds_q[c][i] <= holds_q[c][i]
              + {1'b0, tbl_lk_grant[c] && tbl_lk_idx[c*IDX_W+:IDX_W] == i[IDX_W-1:0]}
              - {1'b0, tbl_cl_valid[c] && tbl_cl_idx[c*IDX_W+:IDX_W] == i[IDX_W-1:0]};
          if (tbl_lk_grant[c] && tbl_lk_idx[c*IDX_W+:IDX_W] == i[IDX_W-1:0]) last_q[c][i] <= grant_last[c];
        end
      end
    end
  end

  // a close without keep releases the entry in this cycle
  function automatic logic released(input logic [IDX_W-1:0] entry);
    released = 1'b0;
    for (int c = 0; c < 2; c++)
      if (tbl_cl_valid[c] && !tbl_cl_keep[c] && tbl_cl_idx[c*IDX_W+:IDX_W] == entry) released = 1'b1;
  endfunction

  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        // a locked entry takes no second hit: no entry is held by two ports,
        // and it is locked exactly while held
        assert (holds_q[0][i] == 2'd0 || holds_q[1][i] == 2'd0);
        assert (lock[i] == (holds_q[0][i] != 2'd0 || holds_q[1][i] != 2'd0));

        // an entry retires once: only while occupied, and by one event
        assert (!(u_tbl.tbl_retire_vec[i] && !occ[i]));
        assert (!(u_tbl.tbl_rollback[i] && u_tbl.tbl_close_retire[i]));
        assert (!(keyv[i] && !occ[i]));
        assert (!(lock[i] && !keyv[i]));
        for (int j = i + 1; j < ENTRIES; j++)
          if (keyv[i] && keyv[j]) assert (u_tbl.tbl_key_q[i] != u_tbl.tbl_key_q[j]);
      end
      if (u_tbl.tbl_free_valid_q)
        assert (occ[u_tbl.tbl_free_idx_q] && !keyv[u_tbl.tbl_free_idx_q] && freed_valid_q &&
                freed_q == u_tbl.tbl_free_idx_q);
      for (int p = 0; p < 2; p++) begin
        // a lookup that meets an entry held and not released reports it
        // locked, and the later of two ports meeting one entry is told
        if (tbl_lk_hit[p] && lock[tbl_lk_idx[p*IDX_W+:IDX_W]] && !released(tbl_lk_idx[p*IDX_W+:IDX_W]))
          assert (tbl_lk_locked[p]);
        if (tbl_lk_hit[0] && tbl_lk_hit[1] && !(tbl_lk_yield[0] && tbl_lk_above[0]) &&
            tbl_lk_idx[4:0] == tbl_lk_idx[9:5])
          assert (tbl_lk_taken[1]);

        // a stale completion never passes: a hit names a keyed entry with the
        // completion's key
        if (tbl_lk_hit[p]) begin
          assert (keyv[tbl_lk_idx[p*IDX_W+:IDX_W]]);
          assert (u_tbl.tbl_key_q[tbl_lk_idx[p*IDX_W+:IDX_W]] == tbl_lk_key[p*KEY_W+:KEY_W]);
        end
      end
    end
  end

endmodule
