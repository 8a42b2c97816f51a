// Response unit: output FIFO, refusals, FLR aborts and the response port.
`include "cm_drbg_widths.vh"

module cm_drsp (
    input wire clk,
    input wire rst_n,

    input wire [`CM_DRBG_NFUNC-1:0] flr_req,

    // RESPONSE PORT
    output wire                         rsp_valid,
    input  wire                         rsp_ready,
    output wire [ `CM_DRBG_BLOCK_W-1:0] rsp_data,
    output wire [  `CM_DRBG_INST_W-1:0] rsp_instance,
    output wire [   `CM_DRBG_TAG_W-1:0] rsp_tag,
    output wire                         rsp_last,
    output wire [`CM_DRBG_STATUS_W-1:0] rsp_status,

    // SEQUENCER
    input  wire                         dseq_drsp_valid,
    input  wire [ `CM_DRBG_BLOCK_W-1:0] dseq_drsp_data,
    input  wire                         dseq_drsp_block,
    input  wire [  `CM_DRBG_INST_W-1:0] dseq_drsp_instance,
    input  wire [   `CM_DRBG_TAG_W-1:0] dseq_drsp_tag,
    input  wire                         dseq_drsp_last,
    input  wire [`CM_DRBG_STATUS_W-1:0] dseq_drsp_status,
    output wire                         drsp_dseq_free,

    // REFUSALS
    input  wire                         dcmd_drsp_valid,
    output wire                         drsp_dcmd_ready,
    input  wire [  `CM_DRBG_INST_W-1:0] dcmd_drsp_instance,
    input  wire [   `CM_DRBG_TAG_W-1:0] dcmd_drsp_tag,
    input  wire [`CM_DRBG_STATUS_W-1:0] dcmd_drsp_status,

    // SELF-TEST
    output wire                         drsp_dkat_valid,
    output wire [ `CM_DRBG_BLOCK_W-1:0] drsp_dkat_data,
    output wire                         drsp_dkat_last,
    output wire [`CM_DRBG_STATUS_W-1:0] drsp_dkat_status,

    // STATISTICS, FLR AND IDLE
    output wire                         drsp_stat_valid,
    output wire [`CM_DRBG_STATUS_W-1:0] drsp_stat_status,
    output wire                         drsp_stat_block,
    output wire [   `CM_DRBG_NFUNC-1:0] drsp_flr_done,
    output wire                         drsp_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FLR_PAD = (1 << CM_DRBG_INST_W) - CM_DRBG_NFUNC;
  localparam [CM_DRBG_INST_W-1:0] KAT_INST = CM_DRBG_KAT_INST[CM_DRBG_INST_W-1:0];

  // FIFO
  wire fifo_empty;
  wire fifo_pop;
  wire [CM_DRBG_BLOCK_W-1:0] head_data;
  wire [CM_DRBG_INST_W-1:0] head_instance;
  wire [CM_DRBG_TAG_W-1:0] head_tag;
  wire head_last;
  wire [CM_DRBG_STATUS_W-1:0] head_status;
  wire head_block;
  wire head_discard;

  // OPEN RESPONSE AND OUTPUT STAGE
  reg open_q;  // response started, last beat not yet loaded
  reg [CM_DRBG_INST_W-1:0] open_inst_q;
  reg [CM_DRBG_TAG_W-1:0] open_tag_q;
  reg prefer_refusal_q;
  reg out_valid_q;
  reg [CM_DRBG_BLOCK_W-1:0] out_data_q;
  reg [CM_DRBG_INST_W-1:0] out_inst_q;
  reg [CM_DRBG_TAG_W-1:0] out_tag_q;
  reg out_last_q;
  reg [CM_DRBG_STATUS_W-1:0] out_status_q;
  reg out_block_q;
  reg out_refusal_q;
  reg skid_valid_q;
  reg [CM_DRBG_BLOCK_W-1:0] skid_data_q;
  reg [CM_DRBG_INST_W-1:0] skid_inst_q;
  reg [CM_DRBG_TAG_W-1:0] skid_tag_q;
  reg skid_last_q;
  reg [CM_DRBG_STATUS_W-1:0] skid_status_q;
  reg skid_block_q;
  reg skid_refusal_q;

  // SIDE OUTPUTS
  reg free_q;
  reg kat_valid_q;
  reg [CM_DRBG_BLOCK_W-1:0] kat_data_q;
  reg kat_last_q;
  reg [CM_DRBG_STATUS_W-1:0] kat_status_q;
  reg stat_valid_q;
  reg [CM_DRBG_STATUS_W-1:0] stat_status_q;
  reg stat_block_q;
  reg [CM_DRBG_NFUNC-1:0] flr_seen_q;

  wire [(1<<CM_DRBG_INST_W)-1:0] flr_ext = {{FLR_PAD{1'b0}}, flr_req};

  cm_drsp_fifo u_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .flr_req      (flr_req),
      .push         (dseq_drsp_valid),
      .push_data    (dseq_drsp_data),
      .push_instance(dseq_drsp_instance),
      .push_tag     (dseq_drsp_tag),
      .push_last    (dseq_drsp_last),
      .push_status  (dseq_drsp_status),
      .push_block   (dseq_drsp_block),
      .pop          (fifo_pop),
      .empty        (fifo_empty),
      .head_data    (head_data),
      .head_instance(head_instance),
      .head_tag     (head_tag),
      .head_last    (head_last),
      .head_status  (head_status),
      .head_block   (head_block),
      .head_discard (head_discard)
  );

  // HEAD DECISION
  wire head_kat = !fifo_empty && (head_instance == KAT_INST);
  wire head_drop = !fifo_empty && !head_kat && head_discard;
  wire head_port = !fifo_empty && !head_kat && !head_discard;
  wire stage_room = !skid_valid_q;
  wire abort_due = open_q && flr_ext[open_inst_q];

  // A refusal waits for a response boundary. When both sides are ready there,
  // the side that did not go last goes.
  wire refusal_turn = stage_room && !open_q && (!head_port || prefer_refusal_q);
  wire refusal_go = refusal_turn && dcmd_drsp_valid;
  wire abort_go = abort_due && stage_room;
  wire fifo_go = head_port && stage_room && !abort_due && !refusal_go;

  assign fifo_pop = head_kat || head_drop || fifo_go;
  assign drsp_dcmd_ready = refusal_turn;

  // NEXT BEAT
  reg                        in_valid;
  reg [ CM_DRBG_BLOCK_W-1:0] in_data;
  reg [  CM_DRBG_INST_W-1:0] in_inst;
  reg [   CM_DRBG_TAG_W-1:0] in_tag;
  reg                        in_last;
  reg [CM_DRBG_STATUS_W-1:0] in_status;
  reg                        in_block;
  reg                        in_refusal;

  always @(*) begin
    in_valid   = abort_go || refusal_go || fifo_go;
    in_data    = head_data;
    in_inst    = head_instance;
    in_tag     = head_tag;
    in_last    = head_last;
    in_status  = head_status;
    in_block   = head_block;
    in_refusal = 1'b0;
    if (abort_go) begin
      in_data   = {CM_DRBG_BLOCK_W{1'b0}};
      in_inst   = open_inst_q;
      in_tag    = open_tag_q;
      in_last   = 1'b1;
      in_status = CM_DRBG_ST_ABORTED;
      in_block  = 1'b0;
    end else if (refusal_go) begin
      in_data    = {CM_DRBG_BLOCK_W{1'b0}};
      in_inst    = dcmd_drsp_instance;
      in_tag     = dcmd_drsp_tag;
      in_last    = 1'b1;
      in_status  = dcmd_drsp_status;
      in_block   = 1'b0;
      in_refusal = 1'b1;
    end
  end

  // OPEN RESPONSE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q           <= 1'b0;
      open_inst_q      <= {CM_DRBG_INST_W{1'b0}};
      open_tag_q       <= {CM_DRBG_TAG_W{1'b0}};
      prefer_refusal_q <= 1'b0;
    end else begin
      if (abort_go) begin
        open_q <= 1'b0;
      end else if (fifo_go) begin
        open_q      <= !head_last;
        open_inst_q <= head_instance;
        open_tag_q  <= head_tag;
      end

      if (refusal_go) begin
        prefer_refusal_q <= 1'b0;
      end else if (fifo_go && !open_q) begin
        prefer_refusal_q <= 1'b1;
      end
    end
  end

  // OUTPUT STAGE
  wire out_take = out_valid_q && rsp_ready;
  wire out_free = !out_valid_q || out_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q  <= skid_valid_q || in_valid;
        skid_valid_q <= 1'b0;
      end else if (in_valid) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (out_free && skid_valid_q) begin
      out_data_q    <= skid_data_q;
      out_inst_q    <= skid_inst_q;
      out_tag_q     <= skid_tag_q;
      out_last_q    <= skid_last_q;
      out_status_q  <= skid_status_q;
      out_block_q   <= skid_block_q;
      out_refusal_q <= skid_refusal_q;
    end else if (out_free && in_valid) begin
      out_data_q    <= in_data;
      out_inst_q    <= in_inst;
      out_tag_q     <= in_tag;
      out_last_q    <= in_last;
      out_status_q  <= in_status;
      out_block_q   <= in_block;
      out_refusal_q <= in_refusal;
    end

    if (!out_free && in_valid) begin
      skid_data_q    <= in_data;
      skid_inst_q    <= in_inst;
      skid_tag_q     <= in_tag;
      skid_last_q    <= in_last;
      skid_status_q  <= in_status;
      skid_block_q   <= in_block;
      skid_refusal_q <= in_refusal;
    end
  end

  assign rsp_valid    = out_valid_q;
  assign rsp_data     = out_data_q;
  assign rsp_instance = out_inst_q;
  assign rsp_tag      = out_tag_q;
  assign rsp_last     = out_last_q;
  assign rsp_status   = out_status_q;

  // FREE, SELF-TEST AND STATISTICS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q        <= 1'b0;
      kat_valid_q   <= 1'b0;
      kat_last_q    <= 1'b0;
      kat_status_q  <= {CM_DRBG_STATUS_W{1'b0}};
      stat_valid_q  <= 1'b0;
      stat_status_q <= {CM_DRBG_STATUS_W{1'b0}};
      stat_block_q  <= 1'b0;
      flr_seen_q    <= {CM_DRBG_NFUNC{1'b0}};
    end else begin
      free_q       <= fifo_pop;
      kat_valid_q  <= head_kat;
      kat_last_q   <= head_last;
      kat_status_q <= head_status;
      stat_valid_q <= out_take && out_last_q;
      stat_block_q <= out_take && out_block_q;
      flr_seen_q   <= flr_req;
      if (out_take) begin
        stat_status_q <= out_status_q;
      end
    end
  end

  always @(posedge clk) begin
    if (head_kat) begin
      kat_data_q <= head_data;
    end
  end

  assign drsp_dseq_free   = free_q;
  assign drsp_dkat_valid  = kat_valid_q;
  assign drsp_dkat_data   = kat_data_q;
  assign drsp_dkat_last   = kat_last_q;
  assign drsp_dkat_status = kat_status_q;
  assign drsp_stat_valid  = stat_valid_q;
  assign drsp_stat_status = stat_status_q;
  assign drsp_stat_block  = stat_block_q;

  // FLR DONE
  // Marks are complete one cycle after the request rises. A beat of the
  // instance already in the output stage must still be taken, and an owed
  // ABORTED beat must have been loaded and taken.
  genvar f;
  generate
    for (f = 0; f < CM_DRBG_NFUNC; f = f + 1) begin : g_flr
      localparam [CM_DRBG_INST_W-1:0] INST = f;
      wire out_holds = out_valid_q && !out_refusal_q && (out_inst_q == INST);
      wire skid_holds = skid_valid_q && !skid_refusal_q && (skid_inst_q == INST);
      wire abort_owed = open_q && (open_inst_q == INST);
      assign drsp_flr_done[f] = flr_req[f] && flr_seen_q[f] && !out_holds && !skid_holds &&
          !abort_owed;
    end
  endgenerate

  assign drsp_idle = fifo_empty && !dcmd_drsp_valid && !open_q && !out_valid_q && !skid_valid_q;

endmodule
