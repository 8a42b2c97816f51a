// TARGETS

bit keep_busy_on;

// Two generates always held by the instance
task automatic keep_busy(int f, int count_min, int count_max);
  while (keep_busy_on) begin
    while ((model.unanswered(f) >= 2 || model.has_maybe(f)) && keep_busy_on) @(posedge clk);
    if (!keep_busy_on) break;
    cmd(OP_GEN, f, $urandom_range(count_max, count_min));
  end
endtask

task automatic start_busy(int first, int last, int count_min, int count_max);
  keep_busy_on = 1;
  for (int f = first; f <= last; f++) begin
    fork
      automatic int g = f;
      keep_busy(g, count_min, count_max);
    join_none
  end
endtask

task automatic instantiate_all(int first, int last);
  for (int f = first; f <= last; f++) cmd(OP_INST, f);
  drain();
endtask

// Output bits per cycle over a window, with the engine kept busy
task automatic measure_output(string name, int first, int last, longint window, real target);
  longint start_beats;
  real figure;
  instantiate_all(first, last);
  start_busy(first, last, 256, 256);
  repeat (5000) @(posedge clk);
  start_beats = model.data_beats;
  repeat (window) @(posedge clk);
  figure = real'(model.data_beats - start_beats) * 128.0 / real'(window);
  keep_busy_on = 0;
  $display("%s: %0.2f output bits per cycle over %0d cycles (target %0.1f)", name, figure, window,
           target);
  check(figure >= target, $sformatf("%s: %0.2f bits per cycle, below %0.1f", name, figure, target));
  drain(40000);
endtask

task automatic test_throughput();
  boot();
  measure_output("throughput", 0, NF - 1, 200000, 121.6);
endtask

task automatic test_single();
  boot();
  measure_output("single instance", 0, 0, 60000, 112.0);
endtask

// Last command beat to first response beat, with the engine idle; the
// target holds for generates without additional input
task automatic test_latency();
  longint worst = 0;
  longint worst_with_a = 0;
  int counts[$] = '{1, 1, 4, 16, 256};
  boot();
  cmd(OP_INST, 0);
  drain();
  for (int rep = 0; rep < 4; rep++) begin
    foreach (counts[k]) begin
      for (int with_a = 0; with_a < 2; with_a++) begin
        longint latency;
        drain();
        repeat (40) @(posedge clk);
        cmd(OP_GEN, 0, counts[k], 0, with_a);
        settle(0);
        latency = rsp_first_cycle - last_close_cycle;
        if (with_a) begin
          if (latency > worst_with_a) worst_with_a = latency;
        end else begin
          if (latency > worst) worst = latency;
          check(latency <= 64, $sformatf("generate of %0d blocks: %0d cycles", counts[k], latency));
        end
      end
    end
  end
  $display("latency: worst %0d cycles from the last command beat to the first response beat (target 64), %0d with additional input",
           worst, worst_with_a);
endtask

task automatic test_fair();
  longint window = 80000;
  boot();
  instantiate_all(0, NF - 1);
  start_busy(0, NF - 1, 1, 16);
  repeat (3000) @(posedge clk);
  fair_on = 1;
  repeat (window) @(posedge clk);
  fair_on = 0;
  keep_busy_on = 0;
  $display("fair: at most %0d responses of other instances between two responses of one (target 33)",
           fair_worst);
  check(fair_worst <= 33, $sformatf("fair: %0d responses of other instances, more than 33",
                                    fair_worst));
  drain(40000);
endtask

// FLRs of instances in every state, with rsp_ready high
task automatic test_flr_bound();
  boot();
  instantiate_all(0, NF - 1);
  start_busy(8, 20, 1, 64);
  for (int k = 0; k < 60; k++) begin
    int f = $urandom_range(7);
    case (k % 4)
      1: cmd(OP_GEN, f, 256, 0, 1);
      2: begin
        u_seed.plan[f].push_back(ANS_SILENT);
        cmd(OP_RESEED, f);
      end
      3: begin
        cmd(OP_GEN, f, 64);
        cmd(OP_GEN, f, 64, 1);
      end
      default: ;
    endcase
    repeat ($urandom_range(120, 5)) @(posedge clk);
    flr(f, $urandom_range(10));
    cmd(OP_INST, f);
    settle(f);
  end
  keep_busy_on = 0;
  $display("flr_bound: worst flr_req to flr_done %0d cycles over %0d FLRs (target 64)", flr_worst,
           flr_count);
  drain(40000);
endtask
