// One seed request as the engine side sends it, and the answer it got
class cm_seed_req;
  int               func;
  bit               gen;
  int               epoch;
  longint           accepted = -1;  // cycle the port took it
  bit               dropped;  // lost to rst_n before or after it was taken

  // Set by the reference model in the cycle after the take
  bit               judged;
  bit               held;  // the design must hold it, not refuse it at once
  bit               maybe_held;  // judged while the held request's answer was on the port
  bit               ok_allowed;
  bit               empty_allowed;
  bit               unhealthy_allowed;
  bit               reset_allowed;
  int               flr_mark;

  // Answer
  longint           offered = -1;  // cycle its first beat was first offered
  bit               done;
  bit        [ 1:0] status;
  longint           answered;  // cycle of the last beat
  bit        [31:0] words      [$];  // pool words of an OK answer, in pool order

  function string describe();
    return $sformatf("seed request of function %0d gen %0d taken at %0d", func, gen, accepted);
  endfunction
endclass

// Engine side of the seed port: sends requests, takes answers and logs the seeds
class cm_seed_agent;
  virtual cm_top_if vif;
  cm_ref_model ref_model;
  cm_ctrl_model ctrl;

  // SETTINGS
  int ready_pct = 100;  // chance of seed_rsp_ready per cycle
  int latency_bound = 2000;
  int immediate_bound = 16;  // cycles for an answer the design gives at once
  bit passive;  // an engine drives the port, the agent only watches it
  bit back_to_back;  // seed_req_valid stays high while requests are pending

  // STATE
  bit gen[64];
  cm_seed_req pending[$];
  cm_seed_req open[$];
  cm_seed_req unjudged[$];  // taken in the last cycle
  cm_seed_req answered[$];
  cm_seed_req current;  // answer whose beats are arriving
  int beat_count;

  // RESULTS
  int errors;
  int requests;
  int status_count[4];
  longint latency_max[4];
  longint held_latency_max;

  function new(virtual cm_top_if vif, cm_ref_model ref_model, cm_ctrl_model ctrl);
    this.vif = vif;
    this.ref_model = ref_model;
    this.ctrl = ctrl;
  endfunction

  function void fail(string message);
    errors++;
    $error("[%0d] seed port: %s", vif.cycle, message);
  endfunction

  // A request flips its function's generation bit, as the engine does
  function cm_seed_req request(int f);
    cm_seed_req r = new();
    r.func = f;
    gen[f] = !gen[f];
    r.gen = gen[f];
    pending.push_back(r);
    requests++;
    return r;
  endfunction

  task wait_answer(cm_seed_req r, int timeout);
    longint start = vif.cycle;
    while (!r.done && !r.dropped && vif.cycle < start + timeout) @(posedge vif.clk);
    if (!r.done && !r.dropped) fail($sformatf("no answer within %0d cycles for %s", timeout,
                                              r.describe()));
  endtask

  function bit idle();
    return pending.size() == 0 && open.size() == 0 && current == null;
  endfunction

  task run();
    fork
      if (passive) watch_requests();
      else request_loop();
      answer_loop();
    join_none
  endtask

  // REQUESTS
  task request_loop();
    bit chained = 0;
    vif.seed_req_valid <= 1'b0;
    forever begin
      cm_seed_req r;
      if (!chained) @(posedge vif.clk);
      chained = 0;
      if (!vif.rst_n || pending.size() == 0) continue;
      r = pending.pop_front();
      vif.seed_req_valid    <= 1'b1;
      vif.seed_req_instance <= 6'(r.func);
      vif.seed_req_gen      <= r.gen;
      do @(posedge vif.clk); while (!(vif.rst_n && vif.seed_req_ready) && vif.rst_n);
      chained = back_to_back && vif.rst_n && pending.size() > 0;
      if (!chained) vif.seed_req_valid <= 1'b0;
      if (!vif.rst_n) begin
        r.dropped = 1;
        continue;
      end
      r.accepted = vif.cycle;
      r.epoch = ctrl.epoch;
      unjudged.push_back(r);
      open.push_back(r);
    end
  endtask

  // Requests of an engine wired to the port, taken as the design takes them
  task watch_requests();
    forever begin
      cm_seed_req r;
      @(posedge vif.clk);
      if (!(vif.rst_n && vif.seed_req_valid && vif.seed_req_ready)) continue;
      r = new();
      r.func = vif.seed_req_instance;
      r.gen = vif.seed_req_gen;
      r.accepted = vif.cycle;
      r.epoch = ctrl.epoch;
      requests++;
      unjudged.push_back(r);
      open.push_back(r);
    end
  endtask

  // ANSWERS
  task answer_loop();
    forever begin
      bit ready_seen;
      @(posedge vif.clk);
      ready_seen = vif.seed_rsp_ready;
      if (!passive) vif.seed_rsp_ready <= $urandom_range(99) < ready_pct;
      if (!vif.rst_n) begin
        foreach (open[i]) open[i].dropped = 1;
        open.delete();
        pending.delete();
        unjudged.delete();
        current = null;
        continue;
      end

      // Judged in the cycle after the take, seeing the answers offered by
      // now and those taken before
      if (vif.seed_rsp_valid && current == null) note_offer();
      foreach (unjudged[i]) begin
        if (unjudged[i].accepted >= vif.cycle) continue;
        ref_model.seed_accept(unjudged[i]);
        unjudged[i].judged = 1;
      end
      unjudged = unjudged.find(r) with (!r.judged);
      if (vif.seed_rsp_valid && ready_seen) take_beat();
    end
  endtask

  // The open request an answer on the port is for, among those already
  // judged. With one generation bit the held request and a refused one can
  // carry the same bit, so a refusal goes to the oldest request that was
  // refused.
  function int answered_index();
    int found = -1;
    bit refusal = vif.seed_rsp_status != CM_SEED_OK;
    foreach (open[i]) begin
      if (open[i].func != vif.seed_rsp_instance || open[i].gen != vif.seed_rsp_gen) continue;
      if (!open[i].judged) continue;
      if (refusal && !open[i].held && !open[i].maybe_held) return i;
      if (found < 0) found = i;
    end
    return found;
  endfunction

  function void note_offer();
    int i = answered_index();
    if (i >= 0 && open[i].offered < 0) open[i].offered = vif.cycle;
  endfunction

  function void take_beat();
    bit [127:0] data = vif.seed_rsp_data;
    bit [1:0] status = vif.seed_rsp_status;
    if (current == null) begin
      int found = answered_index();
      if (found < 0) begin
        fail($sformatf("answer for function %0d gen %0d with no such request open",
                       vif.seed_rsp_instance, vif.seed_rsp_gen));
        return;
      end
      current = open[found];
      open.delete(found);
      current.status = status;
      beat_count = 0;
    end else if (vif.seed_rsp_instance != current.func || vif.seed_rsp_gen != current.gen ||
                 status != current.status) begin
      fail($sformatf("beat %0d of the answer to %s changed its instance, gen or status",
                     beat_count, current.describe()));
    end

    // Beat k holds pool words 4k to 4k+3, the first in bits 127:96
    if (status == CM_SEED_OK) begin
      for (int j = 0; j < 4; j++) current.words.push_back(data[127-32*j-:32]);
    end else if (data != 0) begin
      fail($sformatf("answer %0d to %s carries data %h", status, current.describe(), data));
    end
    beat_count++;

    if (status == CM_SEED_OK && vif.seed_rsp_last != (beat_count == 3))
      fail($sformatf("OK answer to %s: last %0d on beat %0d", current.describe(),
                     vif.seed_rsp_last, beat_count));
    if (status != CM_SEED_OK && !vif.seed_rsp_last)
      fail($sformatf("answer %0d to %s longer than one beat", status, current.describe()));
    if (vif.seed_rsp_last || beat_count == 3) finish(current);
  endfunction

  function void finish(cm_seed_req r);
    longint latency;
    string problem;
    current = null;
    r.done = 1;
    r.answered = vif.cycle;
    latency = r.answered - r.accepted;

    // A request judged as the held one's answer left was held unless it was
    // refused at once
    if (r.maybe_held) r.held = r.status == CM_SEED_OK || latency > immediate_bound;
    status_count[r.status]++;
    if (latency > latency_max[r.status]) latency_max[r.status] = latency;
    if (r.held && latency > held_latency_max) held_latency_max = latency;
    if (ready_pct == 100 && latency > latency_bound)
      fail($sformatf("%s answered %0d cycles later", r.describe(), latency));
    if (!r.held && latency > immediate_bound)
      fail($sformatf("%s refused %0d cycles later", r.describe(), latency));
    problem = ref_model.seed_answer(r, latency);
    if (problem != "") fail($sformatf("%s: %s", r.describe(), problem));
    if (r.status == CM_SEED_OK) log_seed(r);
    answered.push_back(r);
  endfunction

  // The seed goes into the delivered-block log, bytes of each word in the
  // order the completions use
  function void log_seed(cm_seed_req r);
    string hex = "";
    foreach (r.words[i]) for (int b = 0; b < 4; b++) hex = {hex, $sformatf("%02h", r.words[i][8*b+:8])};
    $fdisplay(ctrl.entropy_fd, "E %0d %0d %0d %0d %0d %h %s seed", r.epoch, r.func, r.accepted,
              r.answered, r.words.size(), 4 * r.words.size(), hex);
  endfunction

  function void final_checks();
    foreach (open[i]) fail($sformatf("no answer for %s", open[i].describe()));
    if (current != null) fail($sformatf("answer to %s cut short", current.describe()));
  endfunction

  function void summary();
    $display(
        "seed port: %0d requests, %0d OK, %0d EMPTY, %0d UNHEALTHY, %0d RESET; slowest OK %0d, EMPTY %0d, held request %0d cycles; %0d mismatches",
        requests, status_count[CM_SEED_OK], status_count[CM_SEED_EMPTY],
        status_count[CM_SEED_UNHEALTHY], status_count[CM_SEED_RESET], latency_max[CM_SEED_OK],
        latency_max[CM_SEED_EMPTY], held_latency_max, errors);
  endfunction
endclass
