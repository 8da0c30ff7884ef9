module dll_replay_prove (
`include "dll_prove_harness.svh"

  // A replay never skips an unacknowledged TLP: it starts at or before the
  // oldest unacknowledged TLP and not before the oldest one when it was
  // asked for, and each later TLP follows the one before it or the replay
  // starts again, at or before the oldest unacknowledged TLP.
  logic busy_d;
  logic first_q;
  logic [11:0] oldest_q;
  logic [11:0] last_q;
  wire replayed = rp_out_valid && rp_out_sop && rp_out_take;
  wire starting = rp_replay_busy && !busy_d;
  wire [11:0] oldest = starting ? rp_acked_seq + 12'd1 : oldest_q;
  wire [11:0] behind_oldest = rp_acked_seq + 12'd1 - rp_out_seq;
  wire [11:0] after_request = rp_out_seq - oldest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_d   <= 1'b0;
      first_q  <= 1'b0;
      oldest_q <= 12'd0;
      last_q   <= 12'd0;
    end else begin
      busy_d <= rp_replay_busy;
      if (starting) begin
        first_q  <= 1'b1;
        oldest_q <= rp_acked_seq + 12'd1;
      end
      if (replayed) begin
        first_q <= 1'b0;
        last_q  <= rp_out_seq;
      end
    end
  end

  always_comb begin
    if (rst_n && replayed) begin
      if (first_q || starting) assert (behind_oldest < 12'd2048 && after_request < 12'd2048);
      else assert (rp_out_seq == last_q + 12'd1 || behind_oldest < 12'd2048);
    end
  end

endmodule
