module prove_hrt_once (
    input wire         clk,
    input wire         rst_n,
    input wire         rxd_hrt_valid,
    input wire [  5:0] rxd_hrt_func,
    input wire [ 15:0] rxd_hrt_rid,
    input wire [  9:0] rxd_hrt_tag,
    input wire [  2:0] rxd_hrt_tc,
    input wire [  2:0] rxd_hrt_attr,
    input wire [  4:0] rxd_hrt_len,
    input wire [  6:0] rxd_hrt_la,
    input wire [ 11:0] rxd_hrt_bc,
    input wire         pool_hrt_req_ready,
    input wire         pool_hrt_gnt_valid,
    input wire [  3:0] pool_hrt_gnt_words,
    input wire         pool_hrt_gnt_blocked,
    input wire         pool_hrt_word_valid,
    input wire [ 31:0] pool_hrt_word_data,
    input wire         pool_hrt_word_bad,
    input wire [ 32:0] pool_hrt_nonempty,
    input wire [329:0] pool_hrt_level,
    input wire         txa_hrt_ready,
    input wire         txa_hrt_exp_ready,
    input wire [  7:0] sfe_src_state,
    input wire         cnd_kat_ok,
    input wire [ 32:0] ctl_flr_busy,
    input wire         rb_valid,
    input wire         rb_write,
    input wire [  5:0] rb_func,
    input wire [ 15:0] rb_addr,
    input wire [ 31:0] rb_wdata,
    input wire [  3:0] rb_be,
    input wire [ 15:0] watch_rid,       // the tracked requester ID and tag
    input wire [  9:0] watch_tag
);

  `include "cm_defs.vh"
  `include "cm_tlp.vh"

  localparam REC_HEAD_W = 574;
  localparam FUNCS = 6'd2;
  localparam TAGS = 10'd2;

  wire         hrt_rxd_ready;
  wire         hrt_pool_req_valid;
  wire [  5:0] hrt_pool_req_func;
  wire [  3:0] hrt_pool_req_words;
  wire [ 32:0] hrt_pool_wait;
  wire [ 32:0] hrt_pool_claim;
  wire         hrt_pool_act_valid;
  wire [  5:0] hrt_pool_act_func;
  wire         hrt_txa_valid;
  wire         hrt_txa_sop;
  wire         hrt_txa_eop;
  wire [127:0] hrt_txa_data;
  wire         hrt_txa_exp_valid;
  wire         hrt_txa_exp_sop;
  wire         hrt_txa_exp_eop;
  wire [127:0] hrt_txa_exp_data;
  wire [ 32:0] hrt_flr_done;
  wire         hrt_rb_hit;
  wire [ 31:0] hrt_rb_rdata;

  // RX DECODE TIME
  reg  [ 11:0] rxd_time;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxd_time <= 12'd0;
    end else begin
      rxd_time <= rxd_time + 12'd1;
    end
  end

  wire [11:0] rxd_hrt_arrival = rxd_time;

  cm_hrt dut (
      .clk(clk),
      .rst_n(rst_n),
      .rxd_hrt_valid(rxd_hrt_valid),
      .hrt_rxd_ready(hrt_rxd_ready),
      .rxd_hrt_func(rxd_hrt_func),
      .rxd_hrt_rid(rxd_hrt_rid),
      .rxd_hrt_tag(rxd_hrt_tag),
      .rxd_hrt_tc(rxd_hrt_tc),
      .rxd_hrt_attr(rxd_hrt_attr),
      .rxd_hrt_len(rxd_hrt_len),
      .rxd_hrt_la(rxd_hrt_la),
      .rxd_hrt_bc(rxd_hrt_bc),
      .rxd_hrt_arrival(rxd_hrt_arrival),
      .rxd_time(rxd_time),
      .hrt_pool_req_valid(hrt_pool_req_valid),
      .pool_hrt_req_ready(pool_hrt_req_ready),
      .hrt_pool_req_func(hrt_pool_req_func),
      .hrt_pool_req_words(hrt_pool_req_words),
      .pool_hrt_gnt_valid(pool_hrt_gnt_valid),
      .pool_hrt_gnt_words(pool_hrt_gnt_words),
      .pool_hrt_gnt_blocked(pool_hrt_gnt_blocked),
      .pool_hrt_word_valid(pool_hrt_word_valid),
      .pool_hrt_word_data(pool_hrt_word_data),
      .pool_hrt_word_bad(pool_hrt_word_bad),
      .pool_hrt_nonempty(pool_hrt_nonempty),
      .pool_hrt_level(pool_hrt_level),
      .hrt_pool_wait(hrt_pool_wait),
      .hrt_pool_claim(hrt_pool_claim),
      .hrt_pool_act_valid(hrt_pool_act_valid),
      .hrt_pool_act_func(hrt_pool_act_func),
      .hrt_txa_valid(hrt_txa_valid),
      .txa_hrt_ready(txa_hrt_ready),
      .hrt_txa_sop(hrt_txa_sop),
      .hrt_txa_eop(hrt_txa_eop),
      .hrt_txa_data(hrt_txa_data),
      .hrt_txa_exp_valid(hrt_txa_exp_valid),
      .txa_hrt_exp_ready(txa_hrt_exp_ready),
      .hrt_txa_exp_sop(hrt_txa_exp_sop),
      .hrt_txa_exp_eop(hrt_txa_exp_eop),
      .hrt_txa_exp_data(hrt_txa_exp_data),
      .sfe_src_state(sfe_src_state),
      .cnd_kat_ok(cnd_kat_ok),
      .ctl_flr_busy(ctl_flr_busy),
      .hrt_flr_done(hrt_flr_done),
      .rb_valid(rb_valid),
      .rb_write(rb_write),
      .rb_func(rb_func),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_be(rb_be),
      .hrt_rb_hit(hrt_rb_hit),
      .hrt_rb_rdata(hrt_rb_rdata)
  );

  // RESET AT START
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // TRACKED READ
  // Reads are counted by requester ID and tag, for one pair chosen freely
  // and held constant.
  wire       rxd_fire = rxd_hrt_valid && hrt_rxd_ready;
  wire       rxd_watch = rxd_fire && rxd_hrt_rid == watch_rid && rxd_hrt_tag == watch_tag;
  wire       main_watch = hrt_txa_valid && hrt_txa_sop &&
      hrt_txa_data[CM_CD_RID_LO+:16] == watch_rid && hrt_txa_data[CM_CD_TAG_LO+:10] == watch_tag;
  wire       exp_watch = hrt_txa_exp_valid && hrt_txa_exp_sop &&
      hrt_txa_exp_data[CM_CD_RID_LO+:16] == watch_rid &&
      hrt_txa_exp_data[CM_CD_TAG_LO+:10] == watch_tag;
  wire       main_taken = main_watch && txa_hrt_ready;
  wire       exp_taken = exp_watch && txa_hrt_exp_ready;

  reg        open_q;  // tracked read accepted, completion not yet started

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (rxd_watch) begin
      open_q <= 1'b1;
    end else if (main_taken || exp_taken) begin
      open_q <= 1'b0;
    end
  end

  // REQUESTER RULES
  // A requester reuses a tag only after its completion, and RX decode passes
  // reads of 1 to 16 DW. The tracker only moves requester IDs and tags, so
  // two tags of one requester are enough to tell the tracked read from the
  // others, and two functions to cover reads of the same and of another
  // function.
  reg [15:0] watch_rid_q;
  reg [ 9:0] watch_tag_q;

  always @(posedge clk) begin
    watch_rid_q <= watch_rid;
    watch_tag_q <= watch_tag;
  end

  always @(*) begin
    if (started) begin
      assume (watch_rid == watch_rid_q && watch_tag == watch_tag_q);
    end
    if (rxd_hrt_valid) begin
      assume (rxd_hrt_func < FUNCS && rxd_hrt_len != 5'd0 && rxd_hrt_len <= CM_RD_MAX_DW);
      assume (rxd_hrt_rid == 16'd0 && rxd_hrt_tag < TAGS);
    end
    if (rxd_watch) begin
      assume (!open_q);
    end
  end

  // READS HELD WITH THE TRACKED ID
  // Every queue slot and entry that holds a read with the tracked ID is
  // counted, the head of a completion stream only until its first beat is
  // taken. The count and the queue bookkeeping it rests on are asserted in
  // every cycle.
  localparam NE = CM_HRT_ENTRIES;

  function automatic watched;
    input [15:0] rid;
    input [9:0] tag;
    begin
      watched = rid == watch_rid && tag == watch_tag;
    end
  endfunction

  function automatic len_ok;
    input [4:0] len;
    begin
      len_ok = len != 5'd0 && len <= CM_RD_MAX_DW;
    end
  endfunction

  wire [3:0] arr_live;
  wire [3:0] arr_held;
  wire [NE-1:0] entry_held;
  wire [1:0] job_live;
  wire [1:0] job_held;
  wire [3:0] infl_live;
  wire [3:0] infl_held;
  wire [1:0] rec_live;
  wire [1:0] rec_held;
  wire [1:0] lane_live;
  wire [1:0] lane_held;
  wire [NE+13:0] slot_bad;  // a held read of no length

  // A stream head whose first beat is taken no longer counts
  wire main_started = dut.u_cpl.beat_q != 3'd0 && !(dut.u_cpl.out_valid_q && dut.u_cpl.out_sop_q);
  wire exp_started = dut.u_exp.beat_q != 3'd0 && !(dut.u_exp.out_valid_q && dut.u_exp.out_sop_q);

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_four
      localparam [1:0] SLOT = g;
      wire [1:0] arr_off = SLOT - dut.u_arr_fifo.rd_ptr_q;
      wire [1:0] infl_off = SLOT - dut.u_cpl.u_infl_fifo.rd_ptr_q;

      assign arr_live[g] = {1'b0, arr_off} < dut.u_arr_fifo.count_q;
      assign slot_bad[g] = arr_live[g] && !len_ok(dut.u_arr_fifo.mem_q[g][4:0]);
      assign slot_bad[4+g] = infl_live[g] && !len_ok(dut.u_cpl.u_infl_fifo.mem_q[g][8:4]);
      assign arr_held[g] = arr_live[g] &&
          watched(dut.u_arr_fifo.mem_q[g][55:40], dut.u_arr_fifo.mem_q[g][39:30]);
      assign infl_live[g] = {1'b0, infl_off} < dut.u_cpl.u_infl_fifo.count_q;
      assign infl_held[g] = infl_live[g] &&
          watched(dut.u_cpl.u_infl_fifo.mem_q[g][59:44], dut.u_cpl.u_infl_fifo.mem_q[g][43:34]);
    end

    for (g = 0; g < 2; g = g + 1) begin : g_two
      localparam SLOT = g;
      wire job_off = SLOT[0] ^ dut.u_job_fifo.rd_ptr_q;
      wire rec_off = SLOT[0] ^ dut.u_cpl.u_rec_fifo.rd_ptr_q;
      wire lane_off = SLOT[0] ^ dut.u_exp.u_lane_fifo.rd_ptr_q;

      assign job_live[g] = {1'b0, job_off} < dut.u_job_fifo.count_q;
      assign slot_bad[8+g] = job_live[g] && !len_ok(dut.u_job_fifo.mem_q[g][8:4]);
      assign slot_bad[10+g] = rec_live[g] && !len_ok(dut.u_cpl.u_rec_fifo.mem_q[g][516:512]);
      assign slot_bad[12+g] = lane_live[g] && !len_ok(dut.u_exp.u_lane_fifo.mem_q[g][5:1]);
      assign job_held[g] = job_live[g] &&
          watched(dut.u_job_fifo.mem_q[g][59:44], dut.u_job_fifo.mem_q[g][43:34]);
      assign rec_live[g] = {1'b0, rec_off} < dut.u_cpl.u_rec_fifo.count_q;
      assign rec_held[g] = rec_live[g] && !(rec_off == 1'b0 && main_started) &&
          watched(dut.u_cpl.u_rec_fifo.mem_q[g][567:552], dut.u_cpl.u_rec_fifo.mem_q[g][551:542]);
      assign lane_live[g] = {1'b0, lane_off} < dut.u_exp.u_lane_fifo.count_q;
      assign lane_held[g] = lane_live[g] && !(lane_off == 1'b0 && exp_started) &&
          watched(dut.u_exp.u_lane_fifo.mem_q[g][56:41], dut.u_exp.u_lane_fifo.mem_q[g][40:31]);
    end

    for (g = 0; g < NE; g = g + 1) begin : g_entry
      assign slot_bad[14+g] = dut.u_entries.valid_q[g] && !len_ok(dut.u_entries.meta_q[g][4:0]);
      assign entry_held[g] = dut.u_entries.valid_q[g] &&
          watched(dut.u_entries.meta_q[g][55:40], dut.u_entries.meta_q[g][39:30]);
    end
  endgenerate

  function automatic [4:0] ones;
    input [NE+13:0] bits;
    integer b;
    begin
      ones = 5'd0;
      for (b = 0; b < NE + 14; b = b + 1) begin
        ones = ones + {4'd0, bits[b]};
      end
    end
  endfunction

  wire [4:0] held = ones({arr_held, entry_held, job_held, infl_held, rec_held, lane_held});

  // Queue pointers agree with their fill counts
  wire queues_sane =
      dut.u_arr_fifo.count_q <= 3'd4 &&
      dut.u_arr_fifo.wr_ptr_q == dut.u_arr_fifo.rd_ptr_q + dut.u_arr_fifo.count_q[1:0] &&
      dut.u_cpl.u_infl_fifo.count_q <= 3'd4 &&
      dut.u_cpl.u_infl_fifo.wr_ptr_q ==
      dut.u_cpl.u_infl_fifo.rd_ptr_q + dut.u_cpl.u_infl_fifo.count_q[1:0] &&
      dut.u_job_fifo.count_q <= 2'd2 &&
      dut.u_job_fifo.wr_ptr_q == (dut.u_job_fifo.rd_ptr_q ^ dut.u_job_fifo.count_q[0]) &&
      dut.u_cpl.u_rec_fifo.count_q <= 2'd2 &&
      dut.u_cpl.u_rec_fifo.wr_ptr_q ==
      (dut.u_cpl.u_rec_fifo.rd_ptr_q ^ dut.u_cpl.u_rec_fifo.count_q[0]) &&
      dut.u_exp.u_lane_fifo.count_q <= 2'd2 &&
      dut.u_exp.u_lane_fifo.wr_ptr_q ==
      (dut.u_exp.u_lane_fifo.rd_ptr_q ^ dut.u_exp.u_lane_fifo.count_q[0]);

  // A first beat on either lane belongs to the head of its queue
  wire [REC_HEAD_W-1:0] rec_head = dut.u_cpl.u_rec_fifo.mem_q[dut.u_cpl.u_rec_fifo.rd_ptr_q];
  wire [62:0] lane_head = dut.u_exp.u_lane_fifo.mem_q[dut.u_exp.u_lane_fifo.rd_ptr_q];
  wire [5:0] rec_round = {1'b0, rec_head[516:512]} + 6'd3;
  wire [5:0] lane_round = {1'b0, lane_head[5:1]} + 6'd3;
  wire beats_ok =
      (dut.u_cpl.u_rec_fifo.count_q == 2'd0 ? dut.u_cpl.beat_q == 3'd0 :
                                                dut.u_cpl.beat_q <= rec_round[4:2]) &&
      (dut.u_exp.u_lane_fifo.count_q == 2'd0 ? dut.u_exp.beat_q == 3'd0 :
                                                 dut.u_exp.beat_q <= lane_round[4:2]);
  wire main_head_ok = !(dut.u_cpl.out_valid_q && dut.u_cpl.out_sop_q) ||
      (dut.u_cpl.beat_q == 3'd1 && dut.u_cpl.u_rec_fifo.count_q != 2'd0 &&
       dut.u_cpl.out_data_q[CM_CD_RID_LO+:16] == rec_head[567:552] &&
       dut.u_cpl.out_data_q[CM_CD_TAG_LO+:10] == rec_head[551:542]);
  wire exp_head_ok = !(dut.u_exp.out_valid_q && dut.u_exp.out_sop_q) ||
      (dut.u_exp.beat_q == 3'd1 && dut.u_exp.u_lane_fifo.count_q != 2'd0 &&
       dut.u_exp.out_data_q[CM_CD_RID_LO+:16] == lane_head[56:41] &&
       dut.u_exp.out_data_q[CM_CD_TAG_LO+:10] == lane_head[40:31]);

  // PROPERTIES
  always @(posedge clk) begin
    if (rst_n) begin
      if (main_taken || exp_taken) begin
        hrt_no_stray : assert (open_q && !(main_taken && exp_taken));
      end
      hrt_held :
      assert (queues_sane && slot_bad == {(NE + 14) {1'b0}} && beats_ok && main_head_ok &&
              exp_head_ok && held <= {4'd0, open_q});
    end
  end

endmodule
