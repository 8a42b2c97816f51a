// Producer port of the TX arbiter: input register, header build and TLP buffer.
`include "cm_widths.vh"

module cm_txa_port #(
    parameter KIND  = 0,  // as cm_txa_hdr
    parameter DEPTH = 8,  // buffer beats, and so the longest TLP taken
    parameter AW    = 3
) (
    input wire clk,
    input wire rst_n,

    // PRODUCER
    input  wire                           in_valid,
    output wire                           in_ready,
    input  wire                           in_sop,
    input  wire                           in_eop,
    input  wire [         `CM_BEAT_W-1:0] in_data,
    input  wire [         `CM_SNAP_W-1:0] in_snap,   // kept with the TLP from its first beat
    input  wire [                    1:0] in_src,    // posted producer, with the first beat
    input  wire [`CM_NFUNC*`CM_RID_W-1:0] ctl_rid,

    // WITHDRAWAL
    input wire [`CM_NFUNC-1:0] kill,      // functions whose requests are withdrawn now
    input wire [`CM_NFUNC-1:0] kill_prev, // the same a cycle earlier

    // HEAD TLP
    output wire                  head_valid,
    output wire [`CM_FUNC_W-1:0] head_func,
    output wire [`CM_NEED_W-1:0] head_need,
    output wire [`CM_SNAP_W-1:0] head_snap,
    output wire [           1:0] head_src,
    output wire                  head_kill,    // the head TLP is withdrawn
    output wire                  head_flr,     // completion of a request taken in FLR
    output wire                  any_expired,
    input  wire                  head_take,

    // BEATS
    output wire                  beat_valid,
    output wire                  beat_sop,
    output wire                  beat_eop,
    output wire [`CM_BEAT_W-1:0] beat_data,
    input  wire                  beat_take
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files hold more fields than one module uses.
  `include "cm_defs.vh"
  `include "cm_tlp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam KIND_CPL = 0;
  localparam KIND_PST = 1;
  localparam KIND_REQ = 2;
  localparam BEAT_W = CM_BEAT_W;
  localparam META_W = CM_FUNC_W + CM_NEED_W + CM_SNAP_W + 1 + 1 + 2;
  localparam BUF_W = BEAT_W + 2;
  localparam [1:0] SRC_INV = 2'd2;  // invalidate completions are never withdrawn

  function kill_of;
    input [CM_NFUNC-1:0] vec;
    input [CM_FUNC_W-1:0] f;
    integer i;
    begin
      kill_of = 1'b0;
      for (i = 0; i < CM_NFUNC; i = i + 1) begin
        if ({26'd0, f} == i) begin
          kill_of = vec[i];
        end
      end
    end
  endfunction

  function may_drop;
    input [1:0] src;
    begin
      may_drop = (KIND == KIND_REQ) || ((KIND == KIND_PST) && (src != SRC_INV));
    end
  endfunction

  // INPUT REGISTER
  // Ready stays low in reset and in the first cycle after it, so no beat is
  // taken while the port is still in reset.
  reg                  run_q;
  reg                  in_valid_q;
  reg                  in_sop_q;
  reg                  in_eop_q;
  reg  [   BEAT_W-1:0] in_data_q;
  reg  [CM_SNAP_W-1:0] in_snap_q;
  reg  [          1:0] in_src_q;
  reg                  in_fresh_q;  // first beat taken in the last cycle
  reg                  in_mark_q;

  wire                 beat_full;
  wire                 accept = in_valid && in_ready;
  wire                 move = in_valid_q && !beat_full;

  assign in_ready = run_q && (!in_valid_q || !beat_full);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q      <= 1'b0;
      in_valid_q <= 1'b0;
      in_sop_q   <= 1'b0;
      in_eop_q   <= 1'b0;
      in_snap_q  <= {CM_SNAP_W{1'b0}};
      in_src_q   <= 2'd0;
      in_fresh_q <= 1'b0;
    end else begin
      run_q      <= 1'b1;
      in_fresh_q <= accept && in_sop;
      if (accept) begin
        in_valid_q <= 1'b1;
        in_sop_q   <= in_sop;
        in_eop_q   <= in_eop;
        if (in_sop) begin
          in_snap_q <= in_snap;
          in_src_q  <= in_src;
        end
      end else if (move) begin
        in_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      in_data_q <= in_data;
    end
  end

  // HEADER BUILD
  wire [   BEAT_W-1:0] header;
  wire [CM_FUNC_W-1:0] func;
  wire [CM_NEED_W-1:0] need;
  wire                 expired;
  wire                 flr;

  cm_txa_hdr #(
      .KIND(KIND)
  ) u_hdr (
      .desc(in_data_q),
      .ctl_rid(ctl_rid),
      .header(header),
      .func(func),
      .data_need(need),
      .expired(expired),
      .flr(flr)
  );

  // WITHDRAWAL MARKS
  // A request is marked in every cycle in which its function is killed, from
  // the cycle its first beat was taken, which the register sees a cycle
  // late. This mark matters only while the first beat waits here.
  wire in_kill_now = kill_of(kill, func);
  wire in_kill_late = in_fresh_q && kill_of(kill_prev, func);
  wire in_kill = may_drop(in_src_q) && (in_mark_q || in_kill_now || in_kill_late);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_mark_q <= 1'b0;
    end else begin
      in_mark_q <= (accept && in_sop) ? 1'b0 : in_kill;
    end
  end

  // TLP BUFFER
  wire             beat_empty;
  wire [BUF_W-1:0] beat_head;

  /* verilator lint_off PINCONNECTEMPTY */
  // Fill count not needed; the registered full flag gates the input register.
  cm_fifo #(
      .WIDTH(BUF_W),
      .DEPTH(DEPTH),
      .AW(AW)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .push(move),
      .push_data({in_sop_q, in_eop_q, in_sop_q ? header : in_data_q}),
      .pop(beat_take),
      .pop_data(beat_head),
      .full(beat_full),
      .empty(beat_empty),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign beat_valid = !beat_empty;
  assign beat_sop   = beat_head[BUF_W-1];
  assign beat_eop   = beat_head[BUF_W-2];
  assign beat_data  = beat_head[BEAT_W-1:0];

  // TLP DESCRIPTIONS
  // An entry is written with the last beat, so a TLP is offered for
  // arbitration only once it sits whole in the buffer and can leave back to
  // back. Until then the hold register keeps its description and mark.
  reg  [   META_W-1:0] meta_hold_q;
  reg                  hold_mark_q;
  wire [   META_W-1:0] meta_new = {func, need, in_snap_q, expired, flr, in_src_q};
  wire [   META_W-1:0] meta_head;
  wire                 meta_empty;
  wire                 meta_push = move && in_eop_q;
  wire [   META_W-1:0] meta_push_data = in_sop_q ? meta_new : meta_hold_q;
  wire [          1:0] hold_src = meta_hold_q[1:0];
  wire [CM_FUNC_W-1:0] hold_func = meta_hold_q[META_W-1-:CM_FUNC_W];
  wire                 hold_kill = may_drop(hold_src) && (hold_mark_q || kill_of(kill, hold_func));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_hold_q <= {META_W{1'b0}};
      hold_mark_q <= 1'b0;
    end else if (move && in_sop_q) begin
      meta_hold_q <= meta_new;
      hold_mark_q <= in_kill;
    end else begin
      hold_mark_q <= hold_kill;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Never full: every entry stands for a TLP still in the beat buffer.
  cm_fifo #(
      .WIDTH(META_W),
      .DEPTH(DEPTH),
      .AW(AW)
  ) u_meta (
      .clk(clk),
      .rst_n(rst_n),
      .push(meta_push),
      .push_data(meta_push_data),
      .pop(head_take),
      .pop_data(meta_head),
      .full(),
      .empty(meta_empty),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire head_expired;

  assign head_valid = !meta_empty;
  assign {head_func, head_need, head_snap, head_expired, head_flr, head_src} = meta_head;

  // MARKS OF WHOLE TLPS
  // One mark per description, with its own copy of the function, so that
  // every TLP in the buffer is marked and not only the head.
  generate
    if (KIND != KIND_CPL) begin : g_marks
      reg [DEPTH-1:0] mark_q;
      reg [DEPTH-1:0] mark_drop_q;
      reg [CM_FUNC_W-1:0] mark_func_q[0:DEPTH-1];
      reg [AW-1:0] mark_wr_q;
      reg [AW-1:0] mark_rd_q;
      reg [DEPTH-1:0] entry_kill;
      wire push_kill = in_sop_q ? in_kill : hold_kill;
      integer e;

      always @(*) begin
        for (e = 0; e < DEPTH; e = e + 1) begin
          entry_kill[e] = mark_drop_q[e] && (mark_q[e] || kill_of(kill, mark_func_q[e]));
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mark_q      <= {DEPTH{1'b0}};
          mark_drop_q <= {DEPTH{1'b0}};
          mark_wr_q   <= {AW{1'b0}};
          mark_rd_q   <= {AW{1'b0}};
          for (e = 0; e < DEPTH; e = e + 1) begin
            mark_func_q[e] <= {CM_FUNC_W{1'b0}};
          end
        end else begin
          mark_q <= entry_kill;
          if (meta_push) begin
            mark_q[mark_wr_q]      <= push_kill;
            mark_drop_q[mark_wr_q] <= may_drop(meta_push_data[1:0]);
            mark_func_q[mark_wr_q] <= meta_push_data[META_W-1-:CM_FUNC_W];
            mark_wr_q              <= mark_wr_q + 1'b1;
          end
          if (head_take) begin
            mark_rd_q <= mark_rd_q + 1'b1;
          end
        end
      end

      assign head_kill = entry_kill[mark_rd_q];
    end else begin : g_no_marks
      assign head_kill = 1'b0;
    end
  endgenerate

  // EXPIRED COMPLETIONS WAITING
  // Counted from the descriptor taken on the port, so the TLPs ahead of an
  // expired completion are pushed out even while it waits for buffer space.
  reg  [AW:0] expired_count_q;
  wire        expired_taken = accept && in_sop && (KIND == KIND_CPL) && in_data[CM_CD_EXPIRED];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expired_count_q <= {(AW + 1) {1'b0}};
    end else begin
      case ({
        expired_taken, head_take && head_expired
      })
        2'b10:   expired_count_q <= expired_count_q + 1'b1;
        2'b01:   expired_count_q <= expired_count_q - 1'b1;
        default: expired_count_q <= expired_count_q;
      endcase
    end
  end

  assign any_expired = (expired_count_q != {(AW + 1) {1'b0}});

endmodule
