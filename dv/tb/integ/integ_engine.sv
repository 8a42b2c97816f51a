// Command side of the CTR_DRBG engine in the integration bench, with the engine bench's driver, monitor and model.
module integ_engine
  import cm_drbg_model_pkg::*;
(
    input logic clk,
    cm_drbg_if  vif
);

  cm_drbg_model model;
  string        test_name = "integ";
  int           test_errors;
  int           port_fd;

  initial model = new();

  function automatic void check(bit ok, string message);
    if (ok) return;
    test_errors++;
    $error("[%0d] engine: %s", vif.cycle, message);
  endfunction

  `include "drbg_ports.svh"

  // RESPONSE RECORD
  int     last_status[NF];
  longint last_answer[NF];
  int     status_count[NF][8];

  always @(posedge clk) begin
    if (vif.rst_n === 1'b1 && vif.rsp_valid && vif.rsp_ready && vif.rsp_last &&
        vif.rsp_instance < NF) begin
      last_status[vif.rsp_instance] = vif.rsp_status;
      last_answer[vif.rsp_instance] = vif.cycle;
      status_count[vif.rsp_instance][vif.rsp_status]++;
    end
  end

  // SEED LOG
  // Requests and answers at the seed port, in the lines the data check reads.
  // An answer belongs to the oldest open request of its instance with its
  // generation bit, because the pool manager answers a function in order.
  int     seed_fd;
  int     seed_timeout = 4096;
  int     seed_seq[NF];
  int     open_seq[NF][$];
  bit     open_gen[NF][$];
  longint open_sent[NF][$];
  bit     answering;
  int     answer_beat;
  longint answer_first;
  bit [383:0] answer_seed;
  int     seeds_ok[NF];

  initial seed_fd = $fopen("drbg_seed.log", "w");

  always @(posedge clk) begin
    if (vif.rst_n !== 1'b1) begin
      foreach (seed_seq[f]) begin
        seed_seq[f] = 0;
        open_seq[f].delete();
        open_gen[f].delete();
        open_sent[f].delete();
      end
      answering = 0;
    end else begin
      if (vif.seed_req_valid && vif.seed_req_ready && vif.seed_req_instance < NF) begin
        int f;
        f = vif.seed_req_instance;
        $fwrite(seed_fd, "Q %0d %0d %0d %0d %0d\n", epoch, vif.cycle, f, vif.seed_req_gen,
                seed_seq[f]);
        open_seq[f].push_back(seed_seq[f]);
        open_gen[f].push_back(vif.seed_req_gen);
        open_sent[f].push_back(vif.cycle);
        seed_seq[f]++;
      end
      if (vif.seed_rsp_valid && vif.seed_rsp_ready) begin
        if (!answering) begin
          answering    = 1;
          answer_beat  = 0;
          answer_first = vif.cycle;
          answer_seed  = '0;
        end
        if (answer_beat < 3) answer_seed[383-128*answer_beat-:128] = vif.seed_rsp_data;
        answer_beat++;
        if (vif.seed_rsp_last) begin
          int f;
          int k;
          f = vif.seed_rsp_instance;
          k = -1;
          answering = 0;
          if (f < NF) foreach (open_seq[f][i]) if (k < 0 && open_gen[f][i] == vif.seed_rsp_gen) k = i;
          if (k < 0) check(0, $sformatf("seed answer for instance %0d gen %0d matches no request",
                                        f, vif.seed_rsp_gen));
          else begin
            bit late;
            late = vif.cycle - open_sent[f][k] > seed_timeout;
            if (vif.seed_rsp_status == CM_DRBG_SEED_OK && !late) seeds_ok[f]++;
            $fwrite(seed_fd, "A %0d %0d %0d %0d %0d %0d %0d %s %h\n", epoch, answer_first,
                    vif.cycle, f, vif.seed_rsp_gen, open_seq[f][k], vif.seed_rsp_status,
                    late ? "late" : "timely",
                    vif.seed_rsp_status == CM_DRBG_SEED_OK ? answer_seed : 384'd0);
            open_seq[f].delete(k);
            open_gen[f].delete(k);
            open_sent[f].delete(k);
          end
        end
      end
    end
  end

  // BOOT AND DRAIN
  initial begin
    vif.cmd_valid = 1'b0;
    vif.reg_valid = 1'b0;
    vif.rsp_ready = 1'b0;
  end

  task automatic wait_ready(int timeout);
    longint start = vif.cycle;
    while (!first_ready_seen && vif.cycle < start + timeout) @(posedge clk);
    check(first_ready_seen, $sformatf("cmd_ready still low %0d cycles into the run", timeout));
  endtask

  task automatic settle(int f, int budget);
    longint start = vif.cycle;
    while (model.unanswered(f) != 0 && vif.cycle < start + budget) @(posedge clk);
    check(model.unanswered(f) == 0, $sformatf("instance %0d still owed responses after %0d cycles",
                                              f, budget));
  endtask

  // Nothing owed, then every statistic and instance status against the model
  task automatic drain(int budget);
    longint start = vif.cycle;
    rsp_ready_pct = 100;
    while (!model.quiet() && vif.cycle < start + budget) @(posedge clk);
    check(model.quiet(), $sformatf("model still owed responses after a %0d-cycle drain", budget));
    if (!model.quiet()) model.dump();
    repeat (20) @(posedge clk);
    model.settle_dropped();
    reg_check(CM_DRBG_R_STATUS, "STATUS");
    for (int s = 0; s < CM_DRBG_NSTATS; s++)
      reg_check(CM_DRBG_R_STATS + 10'(4 * s), $sformatf("statistic %0d", s));
    for (int f = 0; f < NF; f++)
      reg_check(CM_DRBG_R_INST + 10'(4 * f), $sformatf("INST_STATUS(%0d)", f));
  endtask

  function automatic int close();
    model.final_checks();
    $fwrite(port_fd, "END %0d\n", vif.cycle);
    $fclose(port_fd);
    $fwrite(seed_fd, "END %0d\n", vif.cycle);
    $fclose(seed_fd);
    $display("engine: %0d responses (%0d refusals), %0d data beats, %0d seeds taken, %0d errors",
             model.responses, model.refusals_seen, model.data_beats, model.seeds_taken,
             model.errors + test_errors);
    return model.errors + test_errors;
  endfunction
endmodule
