module fover_keep_shadow (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid_q,
    input logic in_sop_q,
    input logic in_keep,
    input logic keep_q
);

  // keep flag of mutant row 53, which a flush sets instead of clearing
  logic keep_mutant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) keep_mutant_q <= 1'b0;
    else if (flush) keep_mutant_q <= 1'b1;
    else if (in_valid_q && in_sop_q) keep_mutant_q <= in_keep;
  end

  // keep_q is read only for a beat that is not the first of its TLP
  always_comb begin
    if (rst_n && in_valid_q && !in_sop_q) assert (keep_mutant_q == keep_q);
  end

endmodule

module fover_read_stream #(
    parameter integer NP = 2
) (
    input logic          clk,
    input logic          rst_n,
    input logic [NP-1:0] fo_dll_rd_start,
    input logic [NP-1:0] dll_fo_rd_valid,
    input logic [NP-1:0] dll_fo_rd_sop,
    input logic [NP-1:0] dll_fo_rd_eop,
    input logic [NP-1:0] fo_dll_rd_ready,
    input logic [NP-1:0] dll_fo_rd_done
);

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // read stream contract of each data link layer
  logic [NP-1:0] reading_q;
  logic [NP-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q <= '0;
      open_q    <= '0;
    end else begin
      reading_q <= (reading_q | fo_dll_rd_start) & ~dll_fo_rd_done;
      for (int p = 0; p < NP; p++) begin
        if (dll_fo_rd_valid[p] && fo_dll_rd_ready[p]) open_q[p] <= !dll_fo_rd_eop[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      if (rst_n && dll_fo_rd_valid[p]) assume (reading_q[p] && dll_fo_rd_sop[p] == !open_q[p]);
      if (rst_n && dll_fo_rd_done[p]) assume (reading_q[p] && !open_q[p] && !dll_fo_rd_valid[p]);
    end
  end

endmodule

bind cs_fover fover_read_stream u_read_stream (.*);
bind cs_fover_xfer fover_keep_shadow u_keep_shadow (.*);
