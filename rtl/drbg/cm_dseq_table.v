// Per-instance tables of the sequencer: phase, instance state, reseed counter and the running command.
`include "cm_drbg_widths.vh"

module cm_dseq_table (
    input wire                      clk,
    input wire                      rst_n,
    input wire [`CM_DRBG_NFUNC-1:0] flr_req,

    // START PICK
    input wire                       pick_valid,
    input wire [`CM_DRBG_INST_W-1:0] pick_instance,

    // DECISION
    input wire                         dec_valid,
    input wire [  `CM_DRBG_INST_W-1:0] dec_instance,
    input wire [ `CM_DSEQ_PHASE_W-1:0] dec_phase,
    input wire [  `CM_DSEQ_KIND_W-1:0] dec_kind,
    input wire [`CM_DRBG_STATUS_W-1:0] dec_status,
    input wire [   `CM_DRBG_TAG_W-1:0] dec_tag,
    input wire [ `CM_DRBG_COUNT_W-1:0] dec_count,
    input wire                         dec_str,
    input wire [  `CM_DRBG_SLOT_W-1:0] dec_slot,
    input wire                         dec_zero,      // uninstantiate

    // SEED ANSWERS
    input wire                       seed_valid,
    input wire [`CM_DRBG_INST_W-1:0] seed_instance,
    input wire                       seed_ok,
    input wire [ `CM_DRBG_BUF_W-1:0] seed_buf,

    // LOADER
    input wire                       load_pick_valid,
    input wire [`CM_DRBG_INST_W-1:0] load_pick_instance,
    input wire                       load_end_valid,
    input wire [`CM_DRBG_INST_W-1:0] load_end_instance,
    input wire                       load_end_double,

    // COLLECTOR
    input wire                        col_valid,
    input wire [ `CM_DRBG_INST_W-1:0] col_instance,
    input wire [`CM_DSEQ_PHASE_W-1:0] col_phase,
    input wire [ `CM_DSEQ_KIND_W-1:0] col_kind,
    input wire                        col_ready,      // instance becomes ready
    input wire                        col_str_clear,
    input wire                        col_count_one,
    input wire                        col_count_inc,

    // PIPELINE OCCUPANCY
    input wire                       issue_valid,
    input wire [`CM_DRBG_INST_W-1:0] issue_instance,
    input wire                       out_valid,
    input wire [`CM_DRBG_INST_W-1:0] out_instance,

    // ZERO WRITES
    input wire                       zero_valid,
    input wire [`CM_DRBG_INST_W-1:0] zero_instance,

    // READS
    input wire [`CM_DRBG_INST_W-1:0] count_rd_instance,
    output wire [`CM_DRBG_CTR_W-1:0] count_rd,
    output wire [`CM_DRBG_NINST-1:0] start_ok,  // idle, no zero write owed
    output wire [`CM_DRBG_NINST-1:0] wait_u,
    output wire [`CM_DRBG_NINST-1:0] wait_o,
    output wire [`CM_DRBG_NINST-1:0] zero_pend,
    output wire [`CM_DRBG_NINST-1:0] phase_idle,
    output wire [`CM_DRBG_NINST-1:0] pipe_empty,
    output wire [`CM_DRBG_NINST*`CM_DSEQ_KIND_W-1:0] kind_flat,
    output wire [`CM_DRBG_NINST*`CM_DRBG_STATUS_W-1:0] status_flat,
    output wire [`CM_DRBG_NINST*`CM_DRBG_TAG_W-1:0] tag_flat,
    output wire [`CM_DRBG_NINST*`CM_DRBG_COUNT_W-1:0] count_flat,
    output wire [`CM_DRBG_NINST-1:0] str_flat,
    output wire [`CM_DRBG_NINST*`CM_DRBG_SLOT_W-1:0] slot_flat,
    output wire [`CM_DRBG_NINST*`CM_DRBG_BUF_W-1:0] buf_flat,
    output wire [`CM_DRBG_NINST*`CM_DRBG_ISTATE_W-1:0] istate_flat,
    output wire [`CM_DRBG_NFUNC-1:0] flr_done
);

  // The shared include holds more fields than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = CM_DRBG_NINST;

  reg [CM_DSEQ_PHASE_W-1:0] phase_q[0:N-1];
  reg [CM_DRBG_ISTATE_W-1:0] istate_q[0:N-1];
  reg [CM_DRBG_CTR_W-1:0] count_q[0:N-1];  // reseed counter
  reg [CM_DSEQ_INFLIGHT_W-1:0] inflight_q[0:N-1];
  reg [CM_DSEQ_KIND_W-1:0] kind_q[0:N-1];
  reg [CM_DRBG_STATUS_W-1:0] status_q[0:N-1];
  reg [CM_DRBG_TAG_W-1:0] tag_q[0:N-1];
  reg [CM_DRBG_COUNT_W-1:0] blocks_q[0:N-1];
  reg [CM_DRBG_BUF_W-1:0] buf_q[0:N-1];
  reg [N-1:0] str_q;
  reg [N*CM_DRBG_SLOT_W-1:0] slot_q;
  reg [N-1:0] zero_q;
  reg [N-1:0] flr_q;

  wire [N-1:0] flr = {1'b0, flr_req};
  wire [N-1:0] flr_rise = flr & ~flr_q;

  // EVENT DECODE
  wire [N-1:0] one = {{(N - 1) {1'b0}}, 1'b1};
  wire [N-1:0] pick_hit = pick_valid ? one << pick_instance : {N{1'b0}};
  wire [N-1:0] dec_hit = dec_valid ? one << dec_instance : {N{1'b0}};
  wire [N-1:0] seed_hit = seed_valid ? one << seed_instance : {N{1'b0}};
  wire [N-1:0] load_pick_hit = load_pick_valid ? one << load_pick_instance : {N{1'b0}};
  wire [N-1:0] load_end_hit = load_end_valid ? one << load_end_instance : {N{1'b0}};
  wire [N-1:0] col_hit = col_valid ? one << col_instance : {N{1'b0}};
  wire [N-1:0] issue_hit = issue_valid ? one << issue_instance : {N{1'b0}};
  wire [N-1:0] out_hit = out_valid ? one << out_instance : {N{1'b0}};
  wire [N-1:0] zero_hit = zero_valid ? one << zero_instance : {N{1'b0}};

  // The collector's increment reads the counter through one mux, a cycle
  // after the block that ended the generate. It stops at all ones instead of
  // wrapping to zero.
  wire [CM_DRBG_CTR_W-1:0] col_count_now = count_q[col_instance];
  wire col_count_full = &col_count_now;
  wire [CM_DRBG_CTR_W-1:0] col_count_next = col_count_full ? col_count_now : col_count_now + 1'b1;

  integer i;

  // PHASE, INSTANCE STATE AND COUNTER
  // Every actor owns an instance only in its own phase, so at most one event
  // reaches an instance in a cycle. An FLR overrides them all.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < N; i = i + 1) begin
        phase_q[i]  <= CM_DSEQ_PH_IDLE;
        istate_q[i] <= CM_DRBG_IS_UNINST;
        count_q[i]  <= {CM_DRBG_CTR_W{1'b0}};
        kind_q[i]   <= CM_DSEQ_PK_STATUS;
        status_q[i] <= CM_DRBG_ST_OK;
        str_q[i]    <= 1'b0;
        buf_q[i]    <= {CM_DRBG_BUF_W{1'b0}};
      end
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        if (flr[i]) begin
          phase_q[i]  <= CM_DSEQ_PH_IDLE;
          istate_q[i] <= CM_DRBG_IS_UNINST;
          count_q[i]  <= {CM_DRBG_CTR_W{1'b0}};
        end else if (pick_hit[i]) begin
          phase_q[i] <= CM_DSEQ_PH_DECODE;
        end else if (dec_hit[i]) begin
          phase_q[i]  <= dec_phase;
          kind_q[i]   <= dec_kind;
          status_q[i] <= dec_status;
          str_q[i]    <= dec_str;
          if (dec_zero) begin
            istate_q[i] <= CM_DRBG_IS_UNINST;
            count_q[i]  <= {CM_DRBG_CTR_W{1'b0}};
          end
        end else if (seed_hit[i] && phase_q[i] == CM_DSEQ_PH_SEED) begin
          phase_q[i] <= CM_DSEQ_PH_WAIT;
          buf_q[i]   <= seed_buf;
          if (!seed_ok) begin
            kind_q[i]   <= CM_DSEQ_PK_STATUS;
            status_q[i] <= CM_DRBG_ST_NO_ENTROPY;
          end
        end else if (load_pick_hit[i]) begin
          phase_q[i] <= CM_DSEQ_PH_LOAD;
        end else if (load_end_hit[i]) begin
          if (load_end_double) begin
            phase_q[i]  <= CM_DSEQ_PH_WAIT;
            istate_q[i] <= CM_DRBG_IS_FAILED;
            kind_q[i]   <= CM_DSEQ_PK_STATUS;
            status_q[i] <= CM_DRBG_ST_FAILED;
          end else begin
            phase_q[i] <= CM_DSEQ_PH_RUN;
          end
        end else if (col_hit[i]) begin
          phase_q[i]  <= col_phase;
          kind_q[i]   <= col_kind;
          status_q[i] <= CM_DRBG_ST_OK;
          if (col_ready) begin
            istate_q[i] <= CM_DRBG_IS_READY;
          end
          if (col_str_clear) begin
            str_q[i] <= 1'b0;
          end
          if (col_count_one) begin
            count_q[i] <= {{(CM_DRBG_CTR_W - 1) {1'b0}}, 1'b1};
          end else if (col_count_inc) begin
            count_q[i] <= col_count_next;
          end
        end
      end
    end
  end

  // COMMAND FIELDS
  // Written once per command and read only while its phase guards them.
  always @(posedge clk) begin
    for (i = 0; i < N; i = i + 1) begin
      if (dec_hit[i]) begin
        tag_q[i]    <= dec_tag;
        blocks_q[i] <= dec_count;
        slot_q[i*CM_DRBG_SLOT_W+:CM_DRBG_SLOT_W] <= dec_slot;
      end
    end
  end

  // FLR AND ZERO WRITES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flr_q  <= {N{1'b0}};
      zero_q <= {N{1'b0}};
    end else begin
      flr_q <= flr;
      for (i = 0; i < N; i = i + 1) begin
        if (flr_rise[i] || (dec_hit[i] && dec_zero && !flr[i])) begin
          zero_q[i] <= 1'b1;
        end else if (zero_hit[i]) begin
          zero_q[i] <= 1'b0;
        end
      end
    end
  end

  // BLOCKS IN THE PIPELINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < N; i = i + 1) begin
        inflight_q[i] <= {CM_DSEQ_INFLIGHT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        case ({
          issue_hit[i], out_hit[i]
        })
          2'b10:   inflight_q[i] <= inflight_q[i] + 1'b1;
          2'b01:   inflight_q[i] <= inflight_q[i] - 1'b1;
          default: inflight_q[i] <= inflight_q[i];
        endcase
      end
    end
  end

  // FLAT VIEWS
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_flat
      assign start_ok[g] = phase_q[g] == CM_DSEQ_PH_IDLE && !zero_q[g];
      assign wait_u[g] = phase_q[g] == CM_DSEQ_PH_WAIT && !zero_q[g] && !kind_q[g][2];
      assign wait_o[g] = phase_q[g] == CM_DSEQ_PH_WAIT && !zero_q[g] && kind_q[g][2];
      assign phase_idle[g] = phase_q[g] == CM_DSEQ_PH_IDLE;
      assign pipe_empty[g] = inflight_q[g] == {CM_DSEQ_INFLIGHT_W{1'b0}};
      assign kind_flat[g*CM_DSEQ_KIND_W+:CM_DSEQ_KIND_W] = kind_q[g];
      assign status_flat[g*CM_DRBG_STATUS_W+:CM_DRBG_STATUS_W] = status_q[g];
      assign tag_flat[g*CM_DRBG_TAG_W+:CM_DRBG_TAG_W] = tag_q[g];
      assign count_flat[g*CM_DRBG_COUNT_W+:CM_DRBG_COUNT_W] = blocks_q[g];
      assign buf_flat[g*CM_DRBG_BUF_W+:CM_DRBG_BUF_W] = buf_q[g];
      assign istate_flat[g*CM_DRBG_ISTATE_W+:CM_DRBG_ISTATE_W] = istate_q[g];
    end
    for (g = 0; g < N - 1; g = g + 1) begin : g_flr
      assign flr_done[g] = flr_req[g] && flr_q[g] && !zero_q[g] && pipe_empty[g];
    end
  endgenerate

  assign zero_pend = zero_q;
  assign str_flat  = str_q;
  assign slot_flat = slot_q;
  assign count_rd  = count_q[count_rd_instance];

endmodule
