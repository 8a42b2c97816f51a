module prove_atc_drain (
    input wire         clk,
    input wire         rst_n,
    input wire         rb_valid,
    input wire         rb_write,
    input wire [ 31:0] rb_wdata,
    input wire [  3:0] rb_be,
    input wire [  5:0] rb_func,
    input wire [ 15:0] rb_addr,
    input wire [ 32:0] ats_en,
    input wire [ 32:0] bus_master_en,
    input wire [ 32:0] ctl_flr_busy,
    input wire         rxd_atc_valid,
    input wire         rxd_atc_sop,
    input wire         rxd_atc_eop,
    input wire [127:0] rxd_atc_data,
    input wire [  5:0] rxd_atc_func,
    input wire         dma_atc_lk_valid,
    input wire [  1:0] dma_atc_lk_kind,
    input wire [  5:0] dma_atc_lk_func,
    input wire [ 51:0] dma_atc_lk_page,
    input wire [ 32:0] dma_atc_ring_on,
    input wire [  7:0] dma_atc_oldest,
    input wire         txa_atc_req_ready,
    input wire         txa_atc_inv_ready,
    input wire [  5:0] key_func,          // invalidation followed: function and ITag
    input wire [  4:0] key_itag,
    input wire         pick               // follow the write answered in this cycle
);

  localparam [1:0] KIND_FINAL = 2'd1;
  localparam ITAG_LO = 96;  // ITag vector in the completion descriptor
  localparam [7:0] FLIGHT_MAX = 8'd127;

  `include "atc_cache.svh"

  // RESET AT START
  reg started = 1'b0;
  reg rst_n_q;

  always @(posedge clk) begin
    started <= 1'b1;
    rst_n_q <= rst_n;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // KEY HELD FOR THE WHOLE RUN
  reg [5:0] key_func_q;
  reg [4:0] key_itag_q;

  always @(posedge clk) begin
    key_func_q <= key_func;
    key_itag_q <= key_itag;
  end

  always @(*) begin
    assume (key_func < 6'd33);
    if (started) begin
      assume (key_func == key_func_q && key_itag == key_itag_q);
    end
  end

  // RX decode passes functions 0 to 32 only.
  always @(*) begin
    if (rxd_atc_valid) begin
      assume (rxd_atc_func < 6'd33);
    end
  end

  // WRITE NUMBERS GIVEN
  // Every lookup is answered two cycles after it is taken, so the kind is
  // carried along to tell final answers apart.
  wire       lk_take = dma_atc_lk_valid && atc_dma_lk_ready;
  reg  [1:0] kind_s1_q;
  reg  [1:0] kind_s2_q;
  reg  [7:0] given_q;

  wire       numbered = atc_dma_an_valid && atc_dma_an_hit && kind_s2_q == KIND_FINAL;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s1_q <= 2'd0;
      kind_s2_q <= 2'd0;
      given_q   <= 8'd0;
    end else begin
      kind_s1_q <= lk_take ? dma_atc_lk_kind : 2'd0;
      kind_s2_q <= kind_s1_q;
      given_q   <= given_q + numbered;
    end
  end

  // RING ENGINE RETIREMENT
  // The engine retires numbers in order, at most one per cycle and never one
  // not yet given, and it holds fewer than 128 numbered writes.
  reg  [7:0] oldest_q;
  wire [7:0] flight = given_q - dma_atc_oldest;
  wire       retire = dma_atc_oldest != oldest_q;

  always @(posedge clk) begin
    oldest_q <= dma_atc_oldest;
  end

  always @(*) begin
    if (!rst_n || !rst_n_q) begin
      assume (dma_atc_oldest == 8'd0);
    end else begin
      assume (dma_atc_oldest == oldest_q || dma_atc_oldest == oldest_q + 8'd1);
      assume (flight <= FLIGHT_MAX);
    end
  end

  // FOLLOWED WRITE
  reg  [7:0] write_seq_q;
  reg  [7:0] write_ahead_q;  // numbers between the oldest and it
  reg        write_live_q;

  wire       write_retired = write_live_q && retire && write_ahead_q == 8'd0;
  wire       write_live = write_live_q && !write_retired;
  wire       write_pick = numbered && pick && !write_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_live_q  <= 1'b0;
      write_seq_q   <= 8'd0;
      write_ahead_q <= 8'd0;
    end else if (write_pick) begin
      write_live_q  <= 1'b1;
      write_seq_q   <= atc_dma_an_seq;
      write_ahead_q <= atc_dma_an_seq - dma_atc_oldest;
    end else begin
      write_live_q <= write_live;
      if (write_live && retire) begin
        write_ahead_q <= write_ahead_q - 8'd1;
      end
    end
  end

  // FOLLOWED INVALIDATION
  // The host never reuses an ITag of a function before its completion. The
  // invalidation covers every write answered up to the cycle after its clear.
  wire key_arrive = dut.inv_valid && dut.inv_func == key_func && dut.inv_itag == key_itag;
  wire cpl_take = atc_txa_inv_valid && txa_atc_inv_ready;
  wire key_cpl = cpl_take && atc_txa_inv_data[5:0] == key_func &&
      atc_txa_inv_data[ITAG_LO+key_itag];
  reg key_open_q;
  reg key_arrived_q;
  reg key_cover_q;

  always @(*) begin
    if (rst_n && key_open_q) begin
      assume (!key_arrive);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_open_q    <= 1'b0;
      key_arrived_q <= 1'b0;
      key_cover_q   <= 1'b0;
    end else begin
      key_arrived_q <= key_arrive;
      if (key_arrive) begin
        key_open_q  <= 1'b1;
        key_cover_q <= 1'b0;
      end else if (key_arrived_q) begin
        key_cover_q <= write_live || write_pick;
      end else if (!write_live) begin
        key_cover_q <= 1'b0;
      end
      if (key_cpl) begin
        key_open_q <= 1'b0;
      end
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (rst_n) begin
      if (numbered) begin
        atc_number_order : assert (atc_dma_an_seq == given_q);
      end
      if (key_cpl) begin
        atc_drain_one : assert (key_open_q);
        atc_drain_done : assert (!(key_cover_q && write_live));
      end
    end
  end

  // INDUCTION HELPERS
  // Where the followed invalidation sits, and how old every record is
  // against the next number to give. These hold in every reachable state and
  // make the properties inductive. A sweep records after the arrivals queued
  // while it clears, so the queue head may be a few numbers older than the
  // record being drained.
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CLEAR = 3'd1;
  localparam [2:0] ST_RECORD = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_SEND = 3'd4;
  localparam [7:0] GAP_MAX = 8'd104;
  localparam [7:0] SWEEP_SLACK = 8'd3;  // arrivals queued while a sweep clears and records

  wire [7:0] seq = dut.u_look.seq_q;
  wire [2:0] state = dut.u_inval.state_q;
  wire [7:0] record = dut.u_inval.record_q;
  wire [2:0] count = dut.u_inval.u_queue.count_q;
  wire [1:0] rd_ptr = dut.u_inval.u_queue.rd_ptr_q;
  wire [1:0] wr_ptr = dut.u_inval.u_queue.wr_ptr_q;
  wire [34:0] entry[0:3];  // {func, itag, rid, record} from the head on
  wire [3:0] entry_valid;
  wire [3:0] entry_key;
  wire [7:0] entry_gap[0:3];
  wire [7:0] write_gap = seq - write_seq_q;
  wire covered = key_cover_q && write_live_q;

  genvar e;
  generate
    for (e = 0; e < 4; e = e + 1) begin : g_entry
      wire [1:0] index = rd_ptr + e;
      assign entry[e] = dut.u_inval.u_queue.mem_q[index];
      assign entry_valid[e] = count > e;
      assign entry_key[e] = entry_valid[e] && entry[e][34:29] == key_func &&
          entry[e][28:24] == key_itag;
      assign entry_gap[e] = seq - entry[e][7:0];
    end
  endgenerate

  wire at_arrive = dut.u_inval.arrive_q && dut.u_inval.arrive_func_q == key_func &&
      dut.u_inval.arrive_itag_q == key_itag;
  wire at_pending = dut.u_inval.pending_q[key_func][key_itag];
  wire at_tags = state != ST_IDLE && dut.u_inval.cpl_func_q == key_func &&
      dut.u_inval.tags_q[key_itag];
  wire at_send = state == ST_SEND && dut.u_inval.cpl_func_q == key_func &&
      dut.u_inval.cpl_itag_q[key_itag];
  wire [3:0] places = at_arrive + at_pending + at_tags + at_send + entry_key[0] +
      entry_key[1] + entry_key[2] + entry_key[3];

  always @(posedge clk) begin
    if (rst_n) begin
      atc_inv_given : assert (seq == given_q + numbered);
      atc_inv_state : assert (state <= ST_SEND && atc_txa_inv_valid == (state == ST_SEND));
      atc_inv_queue : assert (count <= 3'd4 && wr_ptr == rd_ptr + count[1:0]);
      atc_inv_place : assert (places == {3'd0, key_open_q});
      atc_inv_rx : assert (!(dut.inv_valid && dut.u_rx.first_data_q));
      atc_inv_sweep : assert (count == 3'd0 || !(state == ST_CLEAR || state == ST_RECORD) ||
          entry_gap[0] <= SWEEP_SLACK);
      atc_inv_guard : assert ((state != ST_DRAIN || seq - record <= GAP_MAX) &&
          (count == 3'd0 || entry_gap[0] <= GAP_MAX));
      atc_inv_order : assert ((state != ST_DRAIN || count == 3'd0 ||
          entry_gap[0] <= seq - record + SWEEP_SLACK)
          && (count < 3'd2 || entry_gap[0] >= entry_gap[1])
          && (count < 3'd3 || entry_gap[1] >= entry_gap[2])
          && (count < 3'd4 || entry_gap[2] >= entry_gap[3]));
      atc_inv_write : assert (!write_live_q || (write_ahead_q == write_seq_q - oldest_q &&
          given_q - write_seq_q != 8'd0 && given_q - write_seq_q <= given_q - oldest_q));
      atc_inv_cover : assert (!covered || (
          (!entry_key[0] || entry_gap[0] < write_gap) &&
          (!entry_key[1] || entry_gap[1] < write_gap) &&
          (!entry_key[2] || entry_gap[2] < write_gap) &&
          (!entry_key[3] || entry_gap[3] < write_gap) &&
          (!(at_tags && state == ST_DRAIN) || seq - record < write_gap) &&
          !(state == ST_SEND && (at_tags || at_send))));
    end
  end

endmodule
