`include "cm_drbg_widths.vh"

module tb_dseq;

  `include "cm_drbg_defs.vh"

  localparam int N = CM_DRBG_NINST;
  localparam int NF = CM_DRBG_NFUNC;
  localparam int LAT = CM_DRBG_AES_LAT;
  localparam int DEPTH = CM_DRBG_FIFO_DEPTH;
  localparam int MW = CM_DRBG_META_W;
  localparam int WATCHDOG = 1_500_000;
  localparam int FLR_LIMIT = 64;
  localparam int GEN_END_LIMIT = 4;  // last output entry to the end of a generate

  // DUT PORTS
  logic           clk = 0;
  logic           rst_n = 0;
  logic [ NF-1:0] flr_req = '0;
  logic [  N-1:0] dcmd_dseq_pend = '0;
  logic           dseq_dcmd_start_valid;
  logic [    5:0] dseq_dcmd_start_instance;
  logic           dcmd_dseq_desc_valid = 0;
  logic [    2:0] dcmd_dseq_desc_op = '0;
  logic [    7:0] dcmd_dseq_desc_tag = '0;
  logic [    8:0] dcmd_dseq_desc_count = '0;
  logic           dcmd_dseq_desc_pr = 0;
  logic           dcmd_dseq_desc_str = 0;
  logic [    6:0] dcmd_dseq_desc_slot = '0;
  logic           dseq_dcmd_done_valid;
  logic [    5:0] dseq_dcmd_done_instance;
  logic           dseq_dcmd_str_valid;
  logic [    6:0] dseq_dcmd_str_slot;
  logic [    1:0] dseq_dcmd_str_beat;
  logic [  127:0] dcmd_dseq_str_data = '0;
  logic [   47:0] dcmd_interval = 48'h0000_0001_0000;
  logic           dseq_dstate_rd_valid;
  logic           dstate_dseq_rd_ready;
  logic [    5:0] dseq_dstate_rd_row;
  logic           dstate_dseq_rd_valid = 0;
  logic [  255:0] dstate_dseq_rd_key = '0;
  logic [  127:0] dstate_dseq_rd_v = '0;
  logic           dstate_dseq_rd_double = 0;
  logic           dseq_dstate_wr_valid;
  logic [    5:0] dseq_dstate_wr_row;
  logic [  255:0] dseq_dstate_wr_key;
  logic [  127:0] dseq_dstate_wr_v;
  logic           dseq_daes_valid;
  logic [  255:0] dseq_daes_key;
  logic [  127:0] dseq_daes_block;
  logic [ MW-1:0] dseq_daes_meta;
  logic           daes_dseq_valid;
  logic [  127:0] daes_dseq_block;
  logic [ MW-1:0] daes_dseq_meta;
  logic           dseq_dseed_req_valid;
  logic [    5:0] dseq_dseed_req_instance;
  logic           dseed_dseq_done_valid = 0;
  logic [    5:0] dseed_dseq_done_instance = '0;
  logic           dseed_dseq_done_ok = 0;
  logic [    1:0] dseed_dseq_done_buf = '0;
  logic [    1:0] dseq_dseed_sel;
  logic [  383:0] dseed_dseq_seed;
  logic           dseq_dseed_rel_valid;
  logic [    1:0] dseq_dseed_rel_buf;
  logic           dseq_drsp_valid;
  logic [  127:0] dseq_drsp_data;
  logic [    5:0] dseq_drsp_instance;
  logic [    7:0] dseq_drsp_tag;
  logic           dseq_drsp_last;
  logic [    2:0] dseq_drsp_status;
  logic           dseq_drsp_block;
  logic           drsp_dseq_free = 0;
  logic           dkat_dseq_valid = 0;
  logic           dseq_dkat_ready;
  logic [  255:0] dkat_dseq_key = '0;
  logic [  127:0] dkat_dseq_block = '0;
  logic           dseq_dkat_valid;
  logic [  127:0] dseq_dkat_block;
  logic [2*N-1:0] dseq_inst_state;
  logic           dseq_idle;
  logic [ NF-1:0] dseq_flr_done;
  logic           dseq_err_valid;
  logic [    5:0] dseq_err_instance;

  always #1 clk = ~clk;

  cm_dseq dut (.*);

  // STAND-IN CIPHER
  // An invertible mix of key and block that is plainly not AES, so the bench
  // checks the control flow and never a cipher.
  function automatic logic [127:0] mix(logic [255:0] key, logic [127:0] block);
    return {block[126:0], block[127]} ^ key[255:128] ^ {key[122:0], key[127:123]};
  endfunction

  logic          pipe_valid[LAT];
  logic [ 127:0] pipe_block[LAT];
  logic [MW-1:0] pipe_meta [LAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < LAT; s++) pipe_valid[s] <= 0;
    end else begin
      pipe_valid[0] <= dseq_daes_valid;
      pipe_block[0] <= mix(dseq_daes_key, dseq_daes_block);
      pipe_meta[0]  <= dseq_daes_meta;
      for (int s = 1; s < LAT; s++) begin
        pipe_valid[s] <= pipe_valid[s-1];
        pipe_block[s] <= pipe_block[s-1];
        pipe_meta[s]  <= pipe_meta[s-1];
      end
    end
  end

  assign daes_dseq_valid = pipe_valid[LAT-1];
  assign daes_dseq_block = pipe_block[LAT-1];
  assign daes_dseq_meta  = pipe_meta[LAT-1];

  // BENCH STATE
  typedef struct {
    int           serial;
    logic [2:0]   op;
    logic [7:0]   tag;
    logic [8:0]   count;
    bit           pr;
    bit           str;
    logic [383:0] str_data;
    bit           which;
    logic [47:0]  interval;
  } cmd_t;

  typedef struct {
    logic [127:0] data;
    bit           last;
    logic [2:0]   status;
    bit           block;
  } item_t;

  typedef struct {
    int           serial;
    bit           ok;
    logic [383:0] data;
  } seed_t;

  typedef struct {
    int           inst;
    int           serial;
    bit           ok;
    logic [383:0] data;
    longint       ready_at;
    int           buffer;
  } sreq_t;

  string test_name;
  longint cycle;
  int errors;
  int checks;
  int serial_next;
  int cmds_done;
  int flrs_done;
  longint blocks_pushed;
  longint state_writes;

  cmd_t cmds[N][$];  // held commands, the head runs when running[i]
  bit running[N];
  int seq_of[N];
  bit evaluated[N];
  item_t expect_q[N][$];
  int current;  // instance whose response has started, or -1
  longint flr_end[N];
  longint last_push[N];  // cycle of the last output block of the running command, or -1
  int raw_at_push[N];
  int raw_taken;
  int gen_ends;
  int gen_end_max;

  // reference CTR_DRBG state
  logic [255:0] ref_key[N];
  logic [127:0] ref_v[N];
  logic [47:0] ref_count[N];
  logic [1:0] ref_state[N];

  // seeds
  seed_t seed_log[N][$];
  sreq_t seed_wait[$];
  sreq_t seed_open[$];
  bit seed_out[N];
  bit buf_busy[4];
  bit buf_held[4];
  int buf_inst[4];
  logic [383:0] seed_buf[4];
  int seed_fail_pct;
  bit seed_fail_next[N];
  int seed_delay_max;

  // state store
  logic [255:0] row_key[N];
  logic [127:0] row_v[N];
  bit ded_arm[N];
  int ded_log[N][$];
  int ded_pos[N][$];  // which read of its command met the double error
  int read_serial[N];
  int read_count[N];
  int read_log[N][$];
  bit rd1_valid;
  logic [255:0] rd1_key;
  logic [127:0] rd1_v;
  bit rd1_double;
  int rd_stall_pct;
  logic rd_stall = 0;

  // response FIFO
  int fifo_inst[$];
  bit fifo_drop[$];
  int rsp_ready_pct;
  bit free_next;

  // raw blocks
  logic [127:0] raw_expect[$];
  int raw_seen;

  // checks deferred by a cycle, after the writes of this cycle land
  int row_check[$];
  int flr_check[$];

  bit keep_busy[N];
  int keep_count;

  assign dseed_dseq_seed = seed_buf[dseq_dseed_sel];
  assign dstate_dseq_rd_ready = !dseq_dstate_wr_valid && !rd_stall;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string what);
    errors++;
    $error("%0d: %s", cycle, what);
  endfunction

  function automatic logic [383:0] rand384();
    return {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
  endfunction

  function automatic logic [1:0] dut_state(int i);
    return dseq_inst_state[2*i+:2];
  endfunction

  // REFERENCE
  function automatic void ref_update(int i, logic [383:0] data);
    logic [383:0] t;
    t = {mix(ref_key[i], ref_v[i] + 128'd1), mix(ref_key[i], ref_v[i] + 128'd2),
         mix(ref_key[i], ref_v[i] + 128'd3)} ^ data;
    ref_key[i] = t[383:128];
    ref_v[i] = t[127:0];
  endfunction

  function automatic void ref_clear(int i);
    ref_key[i]   = '0;
    ref_v[i]     = '0;
    ref_count[i] = '0;
    ref_state[i] = CM_DRBG_IS_UNINST;
  endfunction

  function automatic bit take_seed(int i, int serial, output seed_t s);
    bit found = 0;
    while (seed_log[i].size() != 0 && seed_log[i][0].serial <= serial) begin
      s = seed_log[i].pop_front();
      if (s.serial == serial && !found) found = 1;
      else fail($sformatf("instance %0d: seed taken for command %0d used by none", i, s.serial));
    end
    return found;
  endfunction

  function automatic int count_serial(ref int log_q[$], input int serial);
    int n = 0;
    while (log_q.size() != 0 && log_q[0] <= serial) begin
      if (log_q.pop_front() == serial) n++;
    end
    return n;
  endfunction

  // The response of the running command of instance i, from the reference
  // state, the seed it was given and the double errors its reads met.
  function automatic void evaluate(int i);
    cmd_t c;
    seed_t s;
    bit has_seed;
    bit want_seed = 0;
    int want_reads = 0;
    int reads;
    int deds = 0;
    int ded_at = 0;
    bit bad = 0;
    logic [2:0] status = CM_DRBG_ST_OK;
    logic [383:0] a;
    item_t it;

    c = cmds[i][0];
    has_seed = take_seed(i, c.serial, s);
    reads = count_serial(read_log[i], c.serial);
    while (ded_log[i].size() != 0 && ded_log[i][0] <= c.serial) begin
      if (ded_log[i].pop_front() == c.serial) begin
        deds++;
        ded_at = ded_pos[i][0];
      end
      void'(ded_pos[i].pop_front());
    end
    a = c.str ? c.str_data : '0;
    if (!has_seed) s.ok = 0;

    case (c.op)
      CM_DRBG_OP_UNINST: begin
        ref_clear(i);
      end
      CM_DRBG_OP_INST: begin
        if (ref_state[i] == CM_DRBG_IS_FAILED && i != CM_DRBG_KAT_INST) begin
          status = CM_DRBG_ST_FAILED;
        end else begin
          want_seed = 1;
          if (!s.ok) begin
            status = CM_DRBG_ST_NO_ENTROPY;
          end else begin
            ref_key[i] = '0;
            ref_v[i]   = '0;
            ref_update(i, s.data ^ a);
            ref_count[i] = 1;
            ref_state[i] = CM_DRBG_IS_READY;
          end
        end
      end
      CM_DRBG_OP_RESEED, CM_DRBG_OP_GEN: begin
        if (ref_state[i] == CM_DRBG_IS_FAILED) begin
          status = CM_DRBG_ST_FAILED;
        end else if (ref_state[i] != CM_DRBG_IS_READY) begin
          status = CM_DRBG_ST_NOT_INST;
        end else begin
          bit due = i != CM_DRBG_KAT_INST && (ref_count[i] > c.interval || &ref_count[i]);
          bit reseed = c.op == CM_DRBG_OP_RESEED || c.pr || due;
          bit use_a = c.str;
          if (reseed) begin
            want_seed = 1;
            if (!s.ok) begin
              status = CM_DRBG_ST_NO_ENTROPY;
            end else begin
              want_reads++;
              if (ded_at == want_reads) begin
                bad = 1;
              end else begin
                ref_update(i, s.data ^ a);
                ref_count[i] = 1;
                use_a = 0;
                a = '0;
              end
            end
          end else if (use_a) begin
            want_reads++;
            if (ded_at == want_reads) bad = 1;
            else ref_update(i, a);
          end
          if (c.op == CM_DRBG_OP_GEN && status == CM_DRBG_ST_OK && !bad) begin
            want_reads++;
            if (ded_at == want_reads) begin
              bad = 1;
            end else begin
              for (int j = 1; j <= c.count; j++) begin
                it.data   = mix(ref_key[i], ref_v[i] + j);
                it.last   = j == c.count;
                it.status = CM_DRBG_ST_OK;
                it.block  = 1;
                expect_q[i].push_back(it);
              end
              ref_v[i] = ref_v[i] + c.count;
              ref_update(i, a);
              if (!(&ref_count[i])) ref_count[i] = ref_count[i] + 1;
            end
          end
        end
      end
      default: fail("bench sent a bad opcode");
    endcase

    if (bad) begin
      status = CM_DRBG_ST_FAILED;
      ref_state[i] = CM_DRBG_IS_FAILED;
      expect_q[i].delete();
    end
    if (expect_q[i].size() == 0) begin
      it.data   = '0;
      it.last   = 1;
      it.status = status;
      it.block  = 0;
      expect_q[i].push_back(it);
    end
    checks++;
    if (want_seed != has_seed)
      fail($sformatf(
           "instance %0d command %0d: seed request %0d, expected %0d",
           i,
           c.serial,
           has_seed,
           want_seed
           ));
    if (reads != want_reads)
      fail($sformatf(
           "instance %0d command %0d (op %0d): %0d state reads, expected %0d",
           i,
           c.serial,
           c.op,
           reads,
           want_reads
           ));
    if (deds > 1) fail("more than one double error for one command");
    evaluated[i] = 1;
  endfunction

  // NEIGHBOUR MODELS AND CHECKS
  always @(posedge clk) begin
    if (rst_n) models();
  end

  task automatic models();
    int i;
    int rows_due[$] = row_check;
    int flrs_due[$] = flr_check;

    row_check.delete();
    flr_check.delete();

    // FLR
    for (int f = 0; f < NF; f++) begin
      if (flr_req[f]) begin
        if (current == f) current = -1;
        cmds[f].delete();
        running[f]   = 0;
        evaluated[f] = 0;
        expect_q[f].delete();
        ref_clear(f);
        seed_log[f].delete();
        ded_log[f].delete();
        ded_pos[f].delete();
        read_log[f].delete();
        ded_arm[f] = 0;
        seed_fail_next[f] = 0;
        flr_end[f] = cycle;
        last_push[f] = -1;
        if (seed_out[f]) begin
          for (int k = seed_wait.size() - 1; k >= 0; k--)
          if (seed_wait[k].inst == f) seed_wait.delete(k);
          for (int k = seed_open.size() - 1; k >= 0; k--)
          if (seed_open[k].inst == f) begin
            buf_busy[seed_open[k].buffer] = 0;
            seed_open.delete(k);
          end
          seed_out[f] = 0;
        end
        for (int b = 0; b < 4; b++)
        if (buf_held[b] && buf_inst[b] == f) begin
          buf_held[b] = 0;
          buf_busy[b] = 0;
          seed_buf[b] <= rand384();
        end
        foreach (fifo_inst[k]) if (fifo_inst[k] == f) fifo_drop[k] = 1;
      end
    end

    // responses
    if (dseq_drsp_valid) begin
      item_t it;
      i = dseq_drsp_instance;
      checks++;
      if (fifo_inst.size() >= DEPTH) fail("response pushed into a full FIFO");
      fifo_inst.push_back(i);
      fifo_drop.push_back(0);
      if (i >= N) begin
        fail($sformatf("response for instance %0d", i));
      end else if (current != -1 && current != i) begin
        fail($sformatf("response of %0d interleaved with the response of %0d", i, current));
      end else if (!running[i]) begin
        fail($sformatf("response for instance %0d with no running command", i));
      end else begin
        if (!evaluated[i]) evaluate(i);
        if (expect_q[i].size() == 0) begin
          fail($sformatf("instance %0d: response beat after the last", i));
        end else begin
          it = expect_q[i].pop_front();
          if (dseq_drsp_data !== it.data || dseq_drsp_last !== it.last ||
              dseq_drsp_status !== it.status || dseq_drsp_tag !== cmds[i][0].tag ||
              dseq_drsp_block !== it.block)
            fail($sformatf(
                 "instance %0d: beat %h last %0d status %0d tag %h, expected %h %0d %0d %h",
                 i,
                 dseq_drsp_data,
                 dseq_drsp_last,
                 dseq_drsp_status,
                 dseq_drsp_tag,
                 it.data,
                 it.last,
                 it.status,
                 cmds[i][0].tag
                 ));
          if (it.block) blocks_pushed++;
          if (it.block && it.last) begin
            last_push[i]   = cycle;
            raw_at_push[i] = raw_taken;
          end
          current = it.last ? -1 : i;
        end
      end
    end

    // command ends
    if (dseq_dcmd_done_valid) begin
      i = dseq_dcmd_done_instance;
      checks++;
      if (i >= N || !running[i]) begin
        fail($sformatf("command end for instance %0d with no running command", i));
      end else begin
        if (!evaluated[i] || expect_q[i].size() != 0)
          fail($sformatf("instance %0d: command ended before its response", i));
        if (i < NF && flr_req[i]) fail("command end during FLR");
        void'(cmds[i].pop_front());
        running[i]   = 0;
        evaluated[i] = 0;
        cmds_done++;
        // Raw blocks go ahead of lane O, so each one taken meanwhile adds a cycle.
        if (last_push[i] >= 0) begin
          int delay = int'(cycle - last_push[i]);
          checks++;
          gen_ends++;
          if (delay > gen_end_max) gen_end_max = delay;
          if (delay > GEN_END_LIMIT + raw_taken - raw_at_push[i])
            fail($sformatf(
                 "instance %0d: generate ended %0d cycles after its last output block", i, delay
                 ));
          last_push[i] = -1;
        end
        row_check.push_back(i);
      end
    end

    // command starts and descriptors
    dcmd_dseq_desc_valid <= 0;
    if (dseq_dcmd_start_valid) begin
      i = dseq_dcmd_start_instance;
      checks++;
      if (i >= N || !dcmd_dseq_pend[i]) begin
        fail($sformatf("start of instance %0d without a waiting command", i));
      end else if (running[i]) begin
        fail($sformatf("start of instance %0d while its command runs", i));
      end else if (i < NF && flr_req[i]) begin
        fail("start during FLR");
      end else begin
        cmd_t c = cmds[i][0];
        c.interval = dcmd_interval;
        cmds[i][0] = c;
        running[i] = 1;
        dcmd_dseq_desc_valid <= 1;
        dcmd_dseq_desc_op    <= c.op;
        dcmd_dseq_desc_tag   <= c.tag;
        dcmd_dseq_desc_count <= c.count;
        dcmd_dseq_desc_pr    <= c.pr;
        dcmd_dseq_desc_str   <= c.str;
        dcmd_dseq_desc_slot  <= {i[5:0], c.which};
      end
    end
    for (int k = 0; k < N; k++) begin
      dcmd_dseq_pend[k] <= (k >= NF || !flr_req[k]) &&
          (running[k] ? cmds[k].size() >= 2 : cmds[k].size() >= 1);
    end

    // string reads
    dcmd_dseq_str_data <= {$urandom, $urandom, $urandom, $urandom};
    if (dseq_dcmd_str_valid) begin
      int slot = dseq_dcmd_str_slot;
      int beat = dseq_dcmd_str_beat;
      i = slot / 2;
      if (i < NF && (flr_req[i] || cycle - flr_end[i] < 8)) begin
        // a load ended by the FLR may finish its reads
      end else if (i >= N || !running[i] || cmds[i][0].which != slot % 2 || !cmds[i][0].str ||
                   beat > 2) begin
        fail($sformatf("string read of slot %0d beat %0d not owned by a running command", slot, beat
             ));
      end else begin
        dcmd_dseq_str_data <= cmds[i][0].str_data[383-128*beat-:128];
      end
    end

    // seed requests
    if (dseq_dseed_req_valid) begin
      sreq_t r;
      i = dseq_dseed_req_instance;
      checks++;
      if (i >= N || !running[i]) fail($sformatf("seed request of %0d with no command", i));
      else if (seed_out[i]) fail($sformatf("second seed request of %0d", i));
      else if (i < NF && flr_req[i]) fail("seed request during FLR");
      else begin
        seed_out[i] = 1;
        r.inst = i;
        r.serial = cmds[i][0].serial;
        r.ok = !seed_fail_next[i] && $urandom_range(99) >= seed_fail_pct;
        seed_fail_next[i] = 0;
        r.data = rand384();
        seed_wait.push_back(r);
      end
    end
    for (int b = 0; b < 4 && seed_wait.size() != 0; b++) begin
      if (!buf_busy[b]) begin
        sreq_t r = seed_wait.pop_front();
        buf_busy[b] = 1;
        r.buffer = b;
        r.ready_at = cycle + 2 + $urandom_range(seed_delay_max);
        seed_open.push_back(r);
      end
    end
    dseed_dseq_done_valid <= 0;
    for (int k = 0; k < seed_open.size(); k++) begin
      if (seed_open[k].ready_at <= cycle) begin
        sreq_t r = seed_open[k];
        seed_t s;
        seed_open.delete(k);
        dseed_dseq_done_valid    <= 1;
        dseed_dseq_done_instance <= r.inst;
        dseed_dseq_done_ok       <= r.ok;
        dseed_dseq_done_buf      <= r.buffer;
        seed_out[r.inst] = 0;
        s.serial = r.serial;
        s.ok = r.ok;
        s.data = r.data;
        seed_log[r.inst].push_back(s);
        if (r.ok) begin
          buf_held[r.buffer] = 1;
          buf_inst[r.buffer] = r.inst;
          seed_buf[r.buffer] <= r.data;
        end else begin
          buf_busy[r.buffer] = 0;
        end
        break;
      end
    end
    if (dseq_dseed_rel_valid) begin
      int b = dseq_dseed_rel_buf;
      checks++;
      if (!buf_held[b]) fail($sformatf("release of seed buffer %0d not held", b));
      buf_held[b] = 0;
      buf_busy[b] = 0;
      seed_buf[b] <= rand384();
    end

    // state store
    if (dseq_dstate_wr_valid) begin
      i = dseq_dstate_wr_row;
      state_writes++;
      if (i >= N) fail($sformatf("state write to row %0d", i));
      else begin
        row_key[i] = dseq_dstate_wr_key;
        row_v[i]   = dseq_dstate_wr_v;
      end
    end
    dstate_dseq_rd_valid  <= rd1_valid;
    dstate_dseq_rd_key    <= rd1_key;
    dstate_dseq_rd_v      <= rd1_v;
    dstate_dseq_rd_double <= rd1_double;
    rd1_valid = 0;
    if (dseq_dstate_rd_valid && dstate_dseq_rd_ready) begin
      i = dseq_dstate_rd_row;
      rd1_valid = 1;
      rd1_double = 0;
      if (i >= N) begin
        fail($sformatf("state read of row %0d", i));
      end else begin
        rd1_key = row_key[i];
        rd1_v   = row_v[i];
        if (running[i]) begin
          read_log[i].push_back(cmds[i][0].serial);
          if (read_serial[i] != cmds[i][0].serial) read_count[i] = 0;
          read_serial[i] = cmds[i][0].serial;
          read_count[i]++;
        end
        if (ded_arm[i] && running[i]) begin
          ded_arm[i] = 0;
          rd1_double = 1;
          rd1_key = rand384();
          ded_log[i].push_back(cmds[i][0].serial);
          ded_pos[i].push_back(read_count[i]);
        end
      end
    end
    rd_stall <= $urandom_range(99) < rd_stall_pct;

    // response FIFO
    drsp_dseq_free <= free_next;
    free_next = 0;
    if (fifo_inst.size() > 1 || (fifo_inst.size() == 1 && !dseq_drsp_valid)) begin
      if (fifo_drop[0] || $urandom_range(99) < rsp_ready_pct) begin
        void'(fifo_inst.pop_front());
        void'(fifo_drop.pop_front());
        free_next = 1;
      end
    end

    // raw results
    if (dkat_dseq_valid && dseq_dkat_ready) raw_taken++;
    if (dseq_dkat_valid) begin
      checks++;
      if (raw_expect.size() == 0) fail("raw result with none expected");
      else if (dseq_dkat_block !== raw_expect.pop_front()) fail("raw result differs");
      raw_seen++;
    end

    // FLR completion
    for (int f = 0; f < NF; f++) begin
      if (dseq_flr_done[f] && !flr_req[f]) fail($sformatf("flr_done of %0d without FLR", f));
    end

    // errors
    if (dseq_err_valid) begin
      checks++;
      if (dseq_err_instance >= N || ded_log[dseq_err_instance].size() == 0 &&
          ref_state[dseq_err_instance] != CM_DRBG_IS_FAILED)
        fail($sformatf("error event for %0d with no double error", dseq_err_instance));
    end

    // deferred checks
    foreach (rows_due[k]) begin
      i = rows_due[k];
      if (i < NF && flr_req[i]) continue;
      checks++;
      if (dut_state(i) != ref_state[i])
        fail($sformatf("instance %0d: state %0d, expected %0d", i, dut_state(i), ref_state[i]));
      if (ref_state[i] != CM_DRBG_IS_FAILED) begin
        if (row_key[i] !== ref_key[i] || row_v[i] !== ref_v[i])
          fail($sformatf("instance %0d: stored key or V differs from the reference", i));
        if (dut.u_table.count_q[i] !== ref_count[i])
          fail($sformatf(
               "instance %0d: reseed counter %0d, expected %0d",
               i,
               dut.u_table.count_q[i],
               ref_count[i]
               ));
      end
    end
    foreach (flrs_due[k]) begin
      i = flrs_due[k];
      checks++;
      if (row_key[i] !== '0 || row_v[i] !== '0) fail($sformatf("FLR %0d: row not zero", i));
      if (dut_state(i) != CM_DRBG_IS_UNINST) fail($sformatf("FLR %0d: instance not reset", i));
      if (dut.u_table.count_q[i] !== '0) fail($sformatf("FLR %0d: counter not zero", i));
    end
  endtask

  // STIMULUS
  function automatic void submit(int i, logic [2:0] op, int count = 1, bit pr = 0, bit str = 0);
    cmd_t c;
    c.serial   = serial_next++;
    c.op       = op;
    c.tag      = $urandom;
    c.count    = count;
    c.pr       = pr;
    c.str      = str;
    c.str_data = str ? rand384() : '0;
    c.which    = seq_of[i][0];
    c.interval = '0;
    seq_of[i]++;
    cmds[i].push_back(c);
  endfunction

  task automatic wait_quiet(int limit = 200_000);
    int waited = 0;
    bit busy = 1;
    while (busy) begin
      @(negedge clk);
      busy = 0;
      for (int i = 0; i < N; i++) if (cmds[i].size() != 0) busy = 1;
      if (++waited > limit) begin
        fail("commands still held after the wait");
        for (int i = 0; i < N; i++)
        if (cmds[i].size() != 0)
          $display(
              "  instance %0d: %0d held, running %0d, phase %0d",
              i,
              cmds[i].size(),
              running[i],
              dut.u_table.phase_q[i]
          );
        return;
      end
    end
  endtask

  task automatic check_quiet();
    repeat (40) @(negedge clk);
    checks++;
    if (!dseq_idle) fail("sequencer not idle after every command ended");
    if (dut.u_issue.credit_q != DEPTH) fail($sformatf("credit %0d at rest", dut.u_issue.credit_q));
    for (int b = 0; b < 4; b++) if (buf_busy[b]) fail($sformatf("seed buffer %0d still held", b));
    if (fifo_inst.size() != 0) fail("response FIFO not empty at rest");
  endtask

  task automatic instantiate_all(int first, int last);
    for (int i = first; i <= last; i++) submit(i, CM_DRBG_OP_INST, 1, 0, $urandom_range(1));
    wait_quiet();
  endtask

  task automatic flr(int f, bit check_time = 1);
    int waited = 0;
    @(negedge clk);
    flr_req[f] = 1;
    while (!dseq_flr_done[f]) begin
      @(negedge clk);
      if (++waited > 4 * FLR_LIMIT) begin
        fail($sformatf("FLR of %0d not done", f));
        break;
      end
    end
    if (check_time && waited > FLR_LIMIT) fail($sformatf("FLR of %0d took %0d cycles", f, waited));
    flr_req[f] = 0;
    flr_check.push_back(f);
    flrs_done++;
  endtask

  // Random commands of one instance, weighted to short generates.
  function automatic void random_command(int i, int max_count);
    int pick = $urandom_range(99);
    if (pick < 8) submit(i, CM_DRBG_OP_INST, 1, 0, $urandom_range(1));
    else if (pick < 16) submit(i, CM_DRBG_OP_RESEED, 1, 0, $urandom_range(1));
    else if (pick < 20) submit(i, CM_DRBG_OP_UNINST);
    else
      submit(i, CM_DRBG_OP_GEN, $urandom_range(max_count, 1), $urandom_range(9) == 0,
             $urandom_range(2) == 0);
    if ($urandom_range(199) == 0) ded_arm[i] = 1;
  endfunction

  task automatic random_traffic(int cycles, int max_count, bit with_flr);
    for (int t = 0; t < cycles; t++) begin
      @(negedge clk);
      for (int i = 0; i < N; i++) begin
        if ((i >= NF || !flr_req[i]) && cmds[i].size() < 3 && $urandom_range(15) == 0) begin
          if (ref_state[i] == CM_DRBG_IS_UNINST && $urandom_range(1))
            submit(i, CM_DRBG_OP_INST, 1, 0, $urandom_range(1));
          else if (ref_state[i] == CM_DRBG_IS_FAILED && $urandom_range(1))
            submit(i, CM_DRBG_OP_UNINST);
          else random_command(i, max_count);
        end
      end
      if ($urandom_range(63) == 0) rsp_ready_pct = $urandom_range(100, 10);
      if (with_flr && $urandom_range(299) == 0) begin
        fork
          automatic int f = $urandom_range(NF - 1);
          if (!flr_req[f]) flr(f);
        join_none
      end
    end
  endtask

  // TESTS
  task automatic test_basic();
    // commands on instances that were never instantiated
    submit(0, CM_DRBG_OP_UNINST);
    submit(0, CM_DRBG_OP_GEN, 4);
    submit(5, CM_DRBG_OP_RESEED);
    submit(33, CM_DRBG_OP_GEN, 1, 1);
    wait_quiet();
    // instantiate, generate, reseed
    submit(0, CM_DRBG_OP_INST);
    submit(5, CM_DRBG_OP_INST, 1, 0, 1);
    submit(33, CM_DRBG_OP_INST, 1, 0, 1);
    wait_quiet();
    submit(0, CM_DRBG_OP_GEN, 1);
    submit(0, CM_DRBG_OP_GEN, 3);
    submit(5, CM_DRBG_OP_GEN, 2, 0, 1);
    submit(5, CM_DRBG_OP_RESEED, 1, 0, 1);
    submit(33, CM_DRBG_OP_GEN, 256);
    wait_quiet();
    submit(0, CM_DRBG_OP_GEN, 7, 1);
    submit(0, CM_DRBG_OP_RESEED);
    submit(5, CM_DRBG_OP_INST);
    submit(5, CM_DRBG_OP_GEN, 5);
    wait_quiet();
    // a double error fails the instance until uninstantiate
    ded_arm[0] = 1;
    submit(0, CM_DRBG_OP_RESEED);
    submit(0, CM_DRBG_OP_GEN, 2);
    wait_quiet();
    submit(0, CM_DRBG_OP_INST);
    submit(0, CM_DRBG_OP_UNINST);
    wait_quiet();
    submit(0, CM_DRBG_OP_GEN, 2);
    submit(0, CM_DRBG_OP_INST, 1, 0, 1);
    wait_quiet();
    submit(0, CM_DRBG_OP_GEN, 2);
    // a seed that fails leaves the state unchanged
    seed_fail_next[5] = 1;
    submit(5, CM_DRBG_OP_RESEED, 1, 0, 1);
    submit(5, CM_DRBG_OP_GEN, 3);
    wait_quiet();
    seed_fail_next[33] = 1;
    submit(33, CM_DRBG_OP_INST);
    submit(33, CM_DRBG_OP_GEN, 1, 1);
    wait_quiet();
    seed_fail_next[33] = 1;
    submit(33, CM_DRBG_OP_GEN, 1, 1);
    submit(33, CM_DRBG_OP_GEN, 2);
    wait_quiet();
    // the self-test instance leaves the failed state on instantiate
    ded_arm[33] = 1;
    submit(33, CM_DRBG_OP_GEN, 2);
    wait_quiet();
    checks++;
    if (dut_state(33) != CM_DRBG_IS_FAILED) fail("double error did not fail instance 33");
    submit(33, CM_DRBG_OP_INST, 1, 0, 1);
    submit(33, CM_DRBG_OP_GEN, 2);
    wait_quiet();
    check_quiet();
  endtask

  task automatic test_gen_a();
    instantiate_all(0, 7);
    // additional input with and without prediction resistance
    for (int r = 0; r < 4; r++) begin
      for (int i = 0; i < 8; i++) submit(i, CM_DRBG_OP_GEN, $urandom_range(40, 1), r[0], 1);
      wait_quiet();
    end
    // the counter passes the interval
    dcmd_interval = 48'd2;
    for (int r = 0; r < 4; r++) begin
      for (int i = 0; i < 8; i++) submit(i, CM_DRBG_OP_GEN, $urandom_range(5, 1), 0, i[0]);
      wait_quiet();
    end
    // an interval of zero reseeds every generate
    dcmd_interval = 48'd0;
    for (int i = 0; i < 8; i++) submit(i, CM_DRBG_OP_GEN, 3, 0, 1);
    wait_quiet();
    dcmd_interval = 48'h0000_0001_0000;
    // V wraps modulo 2^128, and counts of 255 and 256
    for (int i = 0; i < 8; i++) begin
      row_v[i] = '1 - 128'(i);
      ref_v[i] = row_v[i];
      submit(i, CM_DRBG_OP_GEN, i < 4 ? 255 : 256, 0, i[1]);
    end
    wait_quiet();
    // carries from the low 32 bits into a high half that is not all ones
    for (int i = 0; i < 8; i++) begin
      row_v[i] = {$urandom, $urandom, $urandom, 32'hffff_ffff - 32'(3 * i)};
      ref_v[i] = row_v[i];
      submit(i, CM_DRBG_OP_GEN, 20, 0, i[0]);
    end
    wait_quiet();
    for (int i = 0; i < 8; i++) begin
      row_v[i] = '1 - 128'(2 + i);
      ref_v[i] = row_v[i];
      submit(i, CM_DRBG_OP_GEN, 1, 0, 1);
    end
    wait_quiet();
    // The reseed counter stops at 2^48 - 1, and a generate that finds it
    // there reseeds, except on the self-test instance. The counters are set
    // from the bench rather than counted up.
    submit(33, CM_DRBG_OP_INST);
    wait_quiet();
    dcmd_interval = '1;
    for (int i = 0; i < 4; i++) begin
      int inst = i == 3 ? 33 : i;
      logic [47:0] start = '1 - 48'(2 - i % 3);
      dut.u_table.count_q[inst] = start;
      ref_count[inst] = start;
      for (int g = 0; g < 3; g++) submit(inst, CM_DRBG_OP_GEN, 2, 0, g[0]);
    end
    wait_quiet();
    checks++;
    if (dut.u_table.count_q[33] !== '1) fail("reseed counter of instance 33 did not stop");
    check_quiet();
  endtask

  task automatic test_random();
    seed_fail_pct = 8;
    rd_stall_pct  = 10;
    dcmd_interval = 48'd4;
    random_traffic(40_000, 12, 0);
    rsp_ready_pct = 100;
    wait_quiet();
    check_quiet();
  endtask

  task automatic test_flr();
    seed_fail_pct = 5;
    rd_stall_pct  = 5;
    dcmd_interval = 48'd5;
    random_traffic(40_000, 40, 1);
    rsp_ready_pct = 100;
    wait_quiet();
    // every function at once, with the pipeline full
    instantiate_all(0, NF - 1);
    for (int i = 0; i < NF; i++) submit(i, CM_DRBG_OP_GEN, 256);
    repeat (300) @(negedge clk);
    for (int f = 0; f < NF; f++) flr_req[f] = 1;
    begin
      int waited = 0;
      while (dseq_flr_done != {NF{1'b1}} && waited < 4 * FLR_LIMIT) begin
        @(negedge clk);
        waited++;
      end
      $display("tb_dseq: all %0d FLRs done after %0d cycles", NF, waited);
      if (waited > FLR_LIMIT) fail($sformatf("FLR of every function took %0d cycles", waited));
    end
    for (int f = 0; f < NF; f++) begin
      flr_req[f] = 0;
      flr_check.push_back(f);
    end
    // two FLRs of one function close together
    instantiate_all(3, 3);
    for (int r = 0; r < 20; r++) begin
      submit(3, CM_DRBG_OP_GEN, 256);
      submit(3, CM_DRBG_OP_INST);
      repeat ($urandom_range(40, 1)) @(negedge clk);
      flr(3);
      repeat ($urandom_range(3)) @(negedge clk);
      flr(3);
      submit(3, CM_DRBG_OP_INST);
      submit(3, CM_DRBG_OP_GEN, 3, 0, 1);
      wait_quiet();
    end
    check_quiet();
  endtask

  task automatic test_credit();
    longint writes_before;
    instantiate_all(0, 15);
    for (int r = 0; r < 6; r++) begin
      for (int i = 0; i < 8; i++) submit(i, CM_DRBG_OP_GEN, 64);
      repeat (200) @(negedge clk);
      // with the FIFO full, updates of lane U still run
      rsp_ready_pct = 0;
      repeat (200) @(negedge clk);
      checks++;
      if (fifo_inst.size() != DEPTH)
        fail($sformatf("FIFO holds %0d while stalled", fifo_inst.size()));
      writes_before = state_writes;
      for (int i = 8; i < 16; i++) submit(i, CM_DRBG_OP_RESEED, 1, 0, 1);
      repeat (300) @(negedge clk);
      checks++;
      if (state_writes - writes_before < 8)
        fail($sformatf("%0d state writes while the FIFO was full", state_writes - writes_before));
      rsp_ready_pct = 30 * (r % 3);
      repeat (100) @(negedge clk);
      rsp_ready_pct = 100;
      wait_quiet();
    end
    check_quiet();
  endtask

  task automatic test_raw();
    instantiate_all(0, 3);
    fork
      begin
        for (int i = 0; i < 4; i++) submit(i, CM_DRBG_OP_GEN, 30, 0, 1);
        for (int i = 0; i < 4; i++) submit(i, CM_DRBG_OP_RESEED, 1, 0, 1);
        wait_quiet();
      end
      begin
        for (int r = 0; r < 200; r++) begin
          logic [255:0] key = {rand384()};
          logic [127:0] block = {$urandom, $urandom, $urandom, $urandom};
          @(negedge clk);
          dkat_dseq_valid = 1;
          dkat_dseq_key   = key;
          dkat_dseq_block = block;
          @(posedge clk);
          while (!dseq_dkat_ready) @(posedge clk);
          raw_expect.push_back(mix(key, block));
          @(negedge clk);
          dkat_dseq_valid = 0;
          repeat ($urandom_range(3)) @(negedge clk);
        end
      end
    join
    repeat (40) @(negedge clk);
    checks++;
    if (raw_seen != 200 || raw_expect.size() != 0) fail($sformatf("%0d raw results", raw_seen));
    check_quiet();
  endtask

  task automatic measure(string what, int window, real floor);
    longint start_blocks;
    real rate;
    repeat (3000) @(negedge clk);
    start_blocks = blocks_pushed;
    repeat (window) @(negedge clk);
    rate = real'(blocks_pushed - start_blocks) / window;
    $display("tb_dseq: %s: %0.4f blocks per cycle, %0.1f bits per cycle", what, rate, 128.0 * rate);
    checks++;
    if (rate < floor) fail($sformatf("%s below %0.3f blocks per cycle", what, floor));
  endtask

  task automatic test_throughput();
    instantiate_all(0, NF - 1);
    keep_count = 256;
    for (int i = 0; i < NF; i++) keep_busy[i] = 1;
    measure("every instance, 256-block generates", 30_000, 0.95);
    for (int i = 0; i < NF; i++) keep_busy[i] = 0;
    wait_quiet();
    keep_busy[7] = 1;
    measure("one instance, next command queued", 30_000, 0.875);
    keep_busy[7] = 0;
    wait_quiet();
    check_quiet();
  endtask

  // Update passes of other instances keep lane U full while short generates
  // end in lane O.
  task automatic test_gen_end();
    instantiate_all(0, NF - 1);
    seed_delay_max = 2;
    for (int t = 0; t < 20_000; t++) begin
      @(negedge clk);
      for (int i = 0; i < NF; i++) begin
        if (cmds[i].size() < 2) begin
          if (i < 4) submit(i, CM_DRBG_OP_GEN, $urandom_range(16, 1));
          else if ($urandom_range(1)) submit(i, CM_DRBG_OP_RESEED);
          else submit(i, CM_DRBG_OP_GEN, 1, 0, 1);
        end
      end
    end
    wait_quiet();
    $display("tb_dseq: %0d generate ends, the latest %0d cycles after the last output block",
             gen_ends, gen_end_max);
    checks++;
    if (gen_ends < 1000) fail($sformatf("only %0d generate ends measured", gen_ends));
    check_quiet();
  endtask

  // Instances kept busy get a new generate whenever fewer than two are held.
  always @(negedge clk) begin
    for (int i = 0; i < NF; i++)
    if (keep_busy[i] && cmds[i].size() < 2) submit(i, CM_DRBG_OP_GEN, keep_count);
  end

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    current = -1;
    seed_delay_max = 20;
    rsp_ready_pct = 100;
    for (int i = 0; i < N; i++) begin
      ref_clear(i);
      row_key[i] = '0;
      row_v[i]   = '0;
      flr_end[i] = -100;
      last_push[i] = -1;
    end
    for (int b = 0; b < 4; b++) seed_buf[b] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (3) @(negedge clk);
    case (test_name)
      "basic": test_basic();
      "gen_a": test_gen_a();
      "random": test_random();
      "flr": test_flr();
      "credit": test_credit();
      "raw": test_raw();
      "throughput": test_throughput();
      "gen_end": test_gen_end();
      default: fail({"unknown test ", test_name});
    endcase
    repeat (5) @(negedge clk);
    $display("tb_dseq %s: %0d checks, %0d commands, %0d FLRs, %0d blocks, %0d errors", test_name,
             checks, cmds_done, flrs_done, blocks_pushed, errors);
    if (checks == 0) $fatal(1, "tb_dseq %s checked nothing", test_name);
    if (errors != 0) $fatal(1, "tb_dseq %s failed", test_name);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog: %s still running after %0d cycles", test_name, WATCHDOG);
  end

endmodule
