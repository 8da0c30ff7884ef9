module dll_window_prove (
`include "dll_prove_harness.svh"

  // a TLP taken from the egress and not yet numbered
  wire pending = u_tx.tx_egr_open_q || (u_tx.x0_valid_q && u_tx.x0_new_q && !u_tx.x0_nullify_q);

  wire [11:0] unacked = rp_next_seq - rp_acked_seq - 12'd1;
  wire [11:0] kept = u_rply.rp_kept;

  // the held range, oldest first, ends before the oldest unacknowledged TLP
  // of the link
  wire [11:0] hold_seq = u_rply.rp_hold_seq;
  wire [11:0] held = u_rply.rp_hold_last_q - hold_seq + 12'd1;
  wire [11:0] live_from = rp_acked_seq + 12'd1 - hold_seq;

  // the split range lies between the held range and the link range
  wire [11:0] split_from = u_rply.rp_split_seq_q - hold_seq;
  wire [11:0] split_to = u_rply.rp_split_last_q + 12'd1 - hold_seq;
  wire [11:0] own_from = u_rply.rp_split_from_q - hold_seq;
  wire [11:0] own_nts = u_rply.rp_split_nts_q - hold_seq;

  always_comb begin
    if (rst_n) begin
      // never more than 2048 TLPs unacknowledged, held TLPs included
      assert (unacked <= 12'd2047);
      assert (kept <= 12'd2047);
      assert (live_from <= kept);
      assert ({1'b0, kept} + {12'd0, pending} <= 13'd2047);
      if (u_tx.x0_valid_q && u_tx.x0_new_q && u_tx.x0_eop_q) assert (!u_tx.tx_egr_open_q);
      if (u_rply.rp_frz_q) assert (held != 12'd0 && held <= live_from);
      if (u_rply.rp_split_q)
        assert (u_rply.rp_frz_q && held <= split_from && split_from < split_to && split_to <= live_from);
      if (u_rply.rp_split_rd_q) assert (u_rply.rp_split_q);
      if (u_rply.rp_split_own_q)
        assert (u_rply.rp_split_q && held <= own_from && own_from <= split_to && split_to <= own_nts
            && own_nts <= live_from);
    end
  end

endmodule
