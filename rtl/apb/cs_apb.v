module cs_apb (
    pclk,
    presetn,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    clk,
    rst_n,
    apb_cfg_valid,
    apb_cfg_write,
    apb_cfg_addr,
    apb_cfg_wdata,
    apb_cfg_strb,
    cfg_apb_done,
    cfg_apb_rdata,
    cfg_apb_err
);

  /* verilator lint_off UNUSEDPARAM */  // shared include file, most fields unused here
  `include "cs_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire pclk;
  input wire presetn;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [CS_APB_ADDR_W-1:0] paddr;
  input wire [CS_REG_W-1:0] pwdata;
  input wire [CS_REG_BE_W-1:0] pstrb;
  output reg [CS_REG_W-1:0] prdata;
  output wire pready;
  output reg pslverr;

  input wire clk;
  input wire rst_n;

  output reg apb_cfg_valid;
  output reg apb_cfg_write;
  output reg [CS_APB_ADDR_W-1:0] apb_cfg_addr;
  output reg [CS_REG_W-1:0] apb_cfg_wdata;
  output reg [CS_REG_BE_W-1:0] apb_cfg_strb;
  input wire cfg_apb_done;
  input wire [CS_REG_W-1:0] cfg_apb_rdata;
  input wire cfg_apb_err;

  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] P_IDLE = 2'd0;
  localparam [STATE_W-1:0] P_REQ = 2'd1;
  localparam [STATE_W-1:0] P_RESP = 2'd2;
  localparam [STATE_W-1:0] P_WAIT_LOW = 2'd3;

  localparam [STATE_W-1:0] C_IDLE = 2'd0;
  localparam [STATE_W-1:0] C_BUSY = 2'd1;
  localparam [STATE_W-1:0] C_ACK = 2'd2;

  // After its own reset the APB side waits until a request that the core took
  // while the reset was low shows on held_sync. The core can take one up to
  // three of its cycles after the reset, and pclk is never faster than clk.
  localparam integer SETTLE_W = 3;
  localparam [SETTLE_W-1:0] SETTLE_CYCLES = 3'd6;

  // apb side
  reg  [      STATE_W-1:0] pstate_q;
  reg                      req_q;
  reg                      alive_q;
  reg                      hold_write_q;
  reg  [CS_APB_ADDR_W-1:0] hold_addr_q;
  reg  [     CS_REG_W-1:0] hold_wdata_q;
  reg  [  CS_REG_BE_W-1:0] hold_strb_q;
  wire                     ack_sync;
  wire                     held_sync;
  wire                     core_up_async;
  wire                     core_up;
  reg  [     SETTLE_W-1:0] settle_q;
  reg                      ack_q;
  reg                      held_q;
  reg  [     CS_REG_W-1:0] core_rdata_q;
  reg                      core_err_q;

  // The core reset clears u_core_up asynchronously, so even a short pulse is
  // seen. Its output falls between pclk edges, so it passes a second
  // synchronizer before any state takes it.
  cs_rst_sync u_core_up (
      .clk      (pclk),
      .rst_in_n (rst_n),
      .rst_out_n(core_up_async)
  );

  cs_sync u_core_up_sync (
      .clk   (pclk),
      .rst_n (presetn),
      .sync_d(core_up_async),
      .sync_q(core_up)
  );

  cs_sync u_ack_sync (
      .clk   (pclk),
      .rst_n (presetn),
      .sync_d(ack_q),
      .sync_q(ack_sync)
  );

  cs_sync u_held_sync (
      .clk   (pclk),
      .rst_n (presetn),
      .sync_d(held_q),
      .sync_q(held_sync)
  );

  wire settled = (settle_q == {SETTLE_W{1'b0}});
  wire core_free = settled && !ack_sync && !held_sync;

  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      pstate_q <= P_IDLE;
      req_q    <= 1'b0;
      alive_q  <= 1'b0;
      settle_q <= SETTLE_CYCLES;
      prdata   <= {CS_REG_W{1'b0}};
      pslverr  <= 1'b0;
    end else begin
      alive_q <= core_up;
      if (!settled) settle_q <= settle_q - 1'b1;
      case (pstate_q)
        P_IDLE: begin
          if (psel && settled && !core_up) begin
            prdata   <= {CS_REG_W{1'b0}};
            pslverr  <= 1'b1;
            pstate_q <= P_RESP;
          end else if (psel && core_free) begin
            req_q    <= 1'b1;
            pstate_q <= P_REQ;
          end
        end
        P_REQ: begin
          if (!core_up) begin
            req_q    <= 1'b0;
            prdata   <= {CS_REG_W{1'b0}};
            pslverr  <= 1'b1;
            pstate_q <= P_RESP;
          end else if (ack_sync) begin
            req_q    <= 1'b0;
            prdata   <= core_rdata_q;
            pslverr  <= core_err_q;
            pstate_q <= P_RESP;
          end
        end
        P_RESP: begin
          if (psel && penable) pstate_q <= P_WAIT_LOW;
        end
        default: begin
          if (!ack_sync) pstate_q <= P_IDLE;
        end
      endcase
    end
  end

  // request payload is held without reset, so a presetn in mid-crossing cannot alter it
  always @(posedge pclk) begin
    if (pstate_q == P_IDLE && psel && core_up && core_free) begin
      hold_write_q <= pwrite;
      hold_addr_q  <= paddr;
      hold_wdata_q <= pwdata;
      hold_strb_q  <= pwrite ? pstrb : {CS_REG_BE_W{1'b0}};
    end
  end

  assign pready = (pstate_q == P_RESP);

  // core side
  reg  [STATE_W-1:0] cstate_q;
  reg                armed_q;
  wire               req_sync;
  wire               alive_sync;

  cs_sync u_req_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .sync_d(req_q),
      .sync_q(req_sync)
  );

  cs_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_alive_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .sync_d(alive_q),
      .sync_q(alive_sync)
  );

  wire accept = (cstate_q == C_IDLE) && req_sync && alive_sync && armed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cstate_q      <= C_IDLE;
      armed_q       <= 1'b0;
      ack_q         <= 1'b0;
      held_q        <= 1'b0;
      apb_cfg_valid <= 1'b0;
      apb_cfg_write <= 1'b0;
    end else begin
      if (!alive_sync) armed_q <= 1'b1;
      if (accept) apb_cfg_write <= hold_write_q;
      case (cstate_q)
        C_IDLE: begin
          if (accept) begin
            apb_cfg_valid <= 1'b1;
            held_q        <= 1'b1;
            cstate_q      <= C_BUSY;
          end
        end
        C_BUSY: begin
          if (cfg_apb_done) begin
            apb_cfg_valid <= 1'b0;
            ack_q         <= 1'b1;
            cstate_q      <= C_ACK;
          end
        end
        default: begin
          if (!req_sync) begin
            ack_q    <= 1'b0;
            held_q   <= 1'b0;
            cstate_q <= C_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      apb_cfg_addr  <= hold_addr_q;
      apb_cfg_wdata <= hold_wdata_q;
      apb_cfg_strb  <= hold_strb_q;
    end
  end

  // The result is read on pclk once the acknowledge has crossed. It has no
  // reset, so a core reset in the same pclk cycle cannot change it under
  // that read.
  always @(posedge clk) begin
    if (cstate_q == C_BUSY && cfg_apb_done) begin
      core_rdata_q <= cfg_apb_rdata;
      core_err_q   <= cfg_apb_err;
    end
  end

endmodule
