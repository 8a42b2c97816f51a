// Zeroize control: drain, pointer reset and one sweeper per bank.
`include "cm_widths.vh"

module cm_pool_zero (
    input wire clk,
    input wire rst_n,

    // REQUESTS
    input wire                  zero_go,
    input wire                  zero_all,
    input wire [`CM_FUNC_W-1:0] zero_func,
    input wire [ `CM_NFUNC-1:0] flr_busy,

    // DRAIN
    input wire [`CM_NFUNC-1:0] drain_busy,
    input wire [`CM_NFUNC-1:0] write_busy,

    // STATUS
    output wire [`CM_NFUNC-1:0] zeroizing,
    output wire [`CM_NFUNC-1:0] zero_clear,
    output reg  [`CM_NFUNC-1:0] pool_flr_done,
    output wire                 zero_busy,

    // SWEEP ACCESS, ONE PER BANK
    output wire [`CM_POOL_BANKS-1:0] sweep_req,
    output wire [`CM_POOL_BANKS*`CM_BANK_AW-1:0] sweep_addr,
    input wire [`CM_POOL_BANKS-1:0] sweep_gnt
);

  // The include file is shared by every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] ZS_IDLE = 2'd0;
  localparam [1:0] ZS_DRAIN = 2'd1;
  localparam [1:0] ZS_SWEEP = 2'd2;

  reg  [              1:0] state_q    [     0:CM_NFUNC-1];
  reg  [     CM_NFUNC-1:0] flr_seen_q;
  reg  [     CM_NFUNC-1:0] command_q;
  wire [     CM_NFUNC-1:0] finish;

  reg  [CM_POOL_BANKS-1:0] active_q;
  reg  [              1:0] sub_q      [0:CM_POOL_BANKS-1];
  reg  [   CM_POOL_AW-1:0] addr_q     [0:CM_POOL_BANKS-1];

  // PER-FUNCTION STATE
  genvar f;
  generate
    for (f = 0; f < CM_NFUNC; f = f + 1) begin : g_func
      wire flr_start = flr_busy[f] && !flr_seen_q[f];
      wire command_start = zero_go && (zero_all || zero_func == f);
      localparam integer SUB = f % CM_BANK_FUNCS;

      assign zero_clear[f] = (state_q[f] == ZS_DRAIN) && !drain_busy[f] && !write_busy[f];
      assign zeroizing[f] = (state_q[f] != ZS_IDLE);
      assign finish[f]     = active_q[f/CM_BANK_FUNCS] && sweep_gnt[f/CM_BANK_FUNCS] &&
                             (sub_q[f/CM_BANK_FUNCS] == SUB[1:0]) &&
                             (addr_q[f/CM_BANK_FUNCS] == {CM_POOL_AW{1'b1}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q[f]       <= ZS_IDLE;
          flr_seen_q[f]    <= 1'b0;
          command_q[f]     <= 1'b0;
          pool_flr_done[f] <= 1'b0;
        end else begin
          case (state_q[f])
            ZS_IDLE: begin
              if (flr_start || command_start) begin
                state_q[f] <= ZS_DRAIN;
              end
            end
            ZS_DRAIN: begin
              if (zero_clear[f]) begin
                state_q[f] <= ZS_SWEEP;
              end
            end
            default: begin
              if (finish[f]) begin
                state_q[f] <= ZS_IDLE;
              end
            end
          endcase

          flr_seen_q[f] <= flr_busy[f];

          if (command_start) begin
            command_q[f] <= 1'b1;
          end else if (finish[f]) begin
            command_q[f] <= 1'b0;
          end

          if (!flr_busy[f]) begin
            pool_flr_done[f] <= 1'b0;
          end else if (finish[f]) begin
            pool_flr_done[f] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  assign zero_busy = |command_q;

  // SWEEPERS
  genvar b;
  generate
    for (b = 0; b < CM_POOL_BANKS; b = b + 1) begin : g_bank
      reg     [1:0] next_sub;
      reg           next_found;
      integer       s;

      always @(*) begin
        next_sub   = 2'd0;
        next_found = 1'b0;
        for (s = CM_BANK_FUNCS - 1; s >= 0; s = s - 1) begin
          if (b * CM_BANK_FUNCS + s < CM_NFUNC) begin
            if (state_q[b*CM_BANK_FUNCS+s] == ZS_SWEEP) begin
              next_sub   = s[1:0];
              next_found = 1'b1;
            end
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          active_q[b] <= 1'b0;
          sub_q[b]    <= 2'd0;
          addr_q[b]   <= {CM_POOL_AW{1'b0}};
        end else if (!active_q[b]) begin
          active_q[b] <= next_found;
          sub_q[b]    <= next_sub;
          addr_q[b]   <= {CM_POOL_AW{1'b0}};
        end else if (sweep_gnt[b]) begin
          addr_q[b] <= addr_q[b] + 1'b1;
          if (addr_q[b] == {CM_POOL_AW{1'b1}}) begin
            active_q[b] <= 1'b0;
          end
        end
      end

      assign sweep_req[b] = active_q[b];
      assign sweep_addr[b*CM_BANK_AW+:CM_BANK_AW] = {sub_q[b], addr_q[b]};
    end
  endgenerate

endmodule
