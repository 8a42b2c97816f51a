package cm_drbg_model_pkg;

  /* verilator lint_off UNUSEDPARAM */
  `include "cm_drbg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int NF = CM_DRBG_NFUNC;
  localparam int EDGE = 16;  // cycles either side of an FLR edge where both readings hold
  localparam int FLR_SETTLE = 16;  // cycles from flr_req rising to the engine acting on it
  localparam int END_EARLY = 34;  // response beats still to go when a command may have ended
  localparam int END_LATE = 34;  // cycles after its last beat by which a command has ended
  localparam int OUT_STAGE = 2;  // beats past the FIFO that an FLR no longer stops

  // SEED ANSWERS of the seed source
  localparam int ANS_OK = 0;
  localparam int ANS_EMPTY = 1;
  localparam int ANS_UNHEALTHY = 2;
  localparam int ANS_RESET = 3;
  localparam int ANS_LATE = 4;  // OK, after the timeout
  localparam int ANS_SILENT = 5;  // never answered
  localparam int ANS_LATE_NEXT = 6;  // OK, once the next request of the instance is out

  function automatic string status_name(int s);
    case (s)
      CM_DRBG_ST_OK: return "OK";
      CM_DRBG_ST_BUSY: return "BUSY";
      CM_DRBG_ST_NOT_INST: return "NOT_INSTANTIATED";
      CM_DRBG_ST_NO_ENTROPY: return "NO_ENTROPY";
      CM_DRBG_ST_ABORTED: return "ABORTED";
      CM_DRBG_ST_FAILED: return "FAILED";
      CM_DRBG_ST_BAD: return "BAD_COMMAND";
      default: return $sformatf("status %0d", s);
    endcase
  endfunction

  function automatic int stat_of_status(int s);
    case (s)
      CM_DRBG_ST_OK: return CM_DRBG_S_RSP_OK;
      CM_DRBG_ST_BUSY: return CM_DRBG_S_RSP_BUSY;
      CM_DRBG_ST_NOT_INST: return CM_DRBG_S_RSP_NOT_INST;
      CM_DRBG_ST_NO_ENTROPY: return CM_DRBG_S_RSP_NO_ENTROPY;
      CM_DRBG_ST_ABORTED: return CM_DRBG_S_RSP_ABORTED;
      CM_DRBG_ST_FAILED: return CM_DRBG_S_RSP_FAILED;
      default: return CM_DRBG_S_RSP_BAD;
    endcase
  endfunction

  // One command from its close on the port to its response
  class cm_drbg_cmd;
    int          id;
    longint      close_cycle;
    bit  [127:0] first;
    int          beats;

    int          op;
    int          inst;  // instance field as sent
    int          tag;
    int          count;
    bit          pr;
    bit          has_str;

    // Refusal statuses still possible, and whether it may have been taken
    bit  [  7:0] refuse_mask;
    bit          may_run;
    bit          in_limbo;  // caught by an FLR of its instance
    bit          dropped;  // taken before an FLR that ended it without a response

    // Run
    bit          visited;
    bit          resolved;
    int          status;
    int          nbeats;
    bit          reseeds;
    bit          wants_seed;
    bit          seed_asked;
    bit          seed_done;
    bit          seed_ok;
    int          delivered;

    function new(int id, longint close_cycle, bit [127:0] first, int beats);
      this.id = id;
      this.close_cycle = close_cycle;
      this.first = first;
      this.beats = beats;
      op = first[2:0];
      inst = first[13:8];
      tag = first[23:16];
      count = first[40:32];
      pr = first[48];
      has_str = first[49];
    endfunction

    function string describe();
      return $sformatf(
          "command %0d (op %0d, instance %0d, tag %0d, count %0d, pr %0b, string %0b, %0d beats, closed at %0d)",
          id, op, inst, tag, count, pr, has_str, beats, close_cycle);
    endfunction

    function bit malformed();
      if (op < CM_DRBG_OP_INST || op > CM_DRBG_OP_UNINST) return 1;
      if (inst > NF - 1) return 1;
      if (beats != (has_str ? 4 : 1)) return 1;
      if (op == CM_DRBG_OP_GEN && (count == 0 || count > CM_DRBG_MAX_COUNT)) return 1;
      if (op == CM_DRBG_OP_UNINST && has_str) return 1;
      return 0;
    endfunction
  endclass

  class cm_drbg_model;
    // SETTINGS
    longint unsigned interval;
    int unsigned timeout;
    bit kat_failed;

    // INSTANCES
    int state[NF];
    longint unsigned ctr[NF];
    cm_drbg_cmd queue[NF][$];  // taken or possibly taken, not yet answered, in order
    cm_drbg_cmd limbo[NF][$];  // caught by an FLR
    longint answered_at[NF][$];  // last beats of commands that may still be held
    int late_beats[NF];  // beats delivered from the output stage after an FLR took hold
    int ded_pending[NF];
    int single_pending[NF];
    int ded_early[NF];  // error events seen ahead of the failing command

    // REFUSALS still owed, certain or possible
    cm_drbg_cmd refusals[$];

    // SEED REQUESTS
    bit req_out[NF];
    bit req_cancelled[NF];
    longint req_sent[NF];
    bit req_gen[NF];
    cm_drbg_cmd req_cmd[NF];
    int ans_beats[NF];
    bit gen_known[NF];
    bit last_gen[NF];
    longint failed_at[NF];  // last request ended by a failure

    // FLR
    bit in_flr[NF];
    longint flr_rise[NF];
    longint flr_fall[NF];

    // RESPONSE ON THE PORT
    bit rsp_open;
    cm_drbg_cmd cur;
    int cur_inst;
    int cur_tag;
    int cur_beats;

    // STATISTICS, lowest and highest count the design may show
    longint stat_lo[CM_DRBG_NSTATS];
    longint stat_hi[CM_DRBG_NSTATS];

    int kat_err_owed;
    int ded_err_owed[NF];

    int errors;
    int next_id;
    longint now;

    // Summary counts
    int responses;
    int data_beats;
    int refusals_seen;
    int seeds_taken;

    function new();
      for (int s = 0; s < CM_DRBG_NSTATS; s++) begin
        stat_lo[s] = 0;
        stat_hi[s] = 0;
      end
      reset();
    endfunction

    function void check(bit ok, string message);
      if (ok) return;
      errors++;
      $error("[%0d] drbg model: %s", now, message);
    endfunction

    function void count(int s, int lo, int hi);
      stat_lo[s] += lo;
      stat_hi[s] += hi;
    endfunction

    // RESET
    // Statistics are cleared, and owed events die with the old engine
    function void reset();
      interval = CM_DRBG_INTERVAL_RESET;
      timeout = CM_DRBG_TIMEOUT_RESET;
      kat_failed = 0;
      for (int f = 0; f < NF; f++) begin
        state[f] = CM_DRBG_IS_UNINST;
        ctr[f] = 0;
        queue[f].delete();
        limbo[f].delete();
        answered_at[f].delete();
        ded_pending[f] = 0;
        single_pending[f] = 0;
        ded_early[f] = 0;
        ded_err_owed[f] = 0;
        req_out[f] = 0;
        req_cancelled[f] = 0;
        req_cmd[f] = null;
        ans_beats[f] = 0;
        gen_known[f] = 0;
        failed_at[f] = -1;
        in_flr[f] = 0;
        flr_rise[f] = -1;
        flr_fall[f] = -1;
      end
      refusals.delete();
      rsp_open = 0;
      cur = null;
      kat_err_owed = 0;
      for (int s = 0; s < CM_DRBG_NSTATS; s++) begin
        stat_lo[s] = 0;
        stat_hi[s] = 0;
      end
    endfunction

    // SELF-TEST
    // Only its seeds and state reads are counted
    function void selftest_done(bit pass);
      if (pass) count(CM_DRBG_S_SEEDS_USED, 2, 2);
      else begin
        count(CM_DRBG_S_SEEDS_USED, 0, 2);
        kat_err_owed++;
      end
      kat_failed = !pass;
    endfunction

    // REGISTERS
    function void reg_write(bit [9:0] addr, bit [31:0] data);
      case ({addr[9:2], 2'b00})
        CM_DRBG_R_INTERVAL_LO: interval[31:0] = data;
        CM_DRBG_R_INTERVAL_HI: interval[47:32] = data[15:0];
        CM_DRBG_R_SEED_TIMEOUT: timeout = data[15:0];
        default: ;
      endcase
    endfunction

    // Read value as {mask, lowest, highest}; statistics only when quiet
    function void reg_expect(bit [9:0] addr, output bit [31:0] mask, output longint lo,
                             output longint hi);
      bit [9:0] a = {addr[9:2], 2'b00};
      mask = 32'hFFFF_FFFF;
      lo = 0;
      hi = 0;
      if (a == CM_DRBG_R_STATUS) begin
        lo = {29'd0, quiet(), kat_failed, 1'b0};
        hi = lo;
      end else if (a == CM_DRBG_R_INTERVAL_LO) begin
        lo = interval[31:0];
        hi = lo;
      end else if (a == CM_DRBG_R_INTERVAL_HI) begin
        lo = interval[47:32];
        hi = lo;
      end else if (a == CM_DRBG_R_SEED_TIMEOUT) begin
        lo = timeout;
        hi = lo;
      end else if (a >= CM_DRBG_R_STATS && a < CM_DRBG_R_STATS + 4 * CM_DRBG_NSTATS) begin
        int s = (a - CM_DRBG_R_STATS) / 4;
        lo = stat_lo[s];
        hi = stat_hi[s];
      end else if (a >= CM_DRBG_R_INST && a < CM_DRBG_R_INST + 4 * NF) begin
        int f = (a - CM_DRBG_R_INST) / 4;
        lo = state[f] | (held(f) << 2);
        hi = lo;
      end
    endfunction

    function int held(int f);
      return queue[f].size();
    endfunction

    // Commands the engine may still hold: those unanswered, and those
    // answered too recently to be sure they have ended
    function int held_max(int f);
      while (answered_at[f].size() != 0 && answered_at[f][0] < now - END_LATE)
        void'(answered_at[f].pop_front());
      return queue[f].size() + answered_at[f].size();
    endfunction

    // Nothing held, owed or on its way
    function bit quiet();
      if (rsp_open) return 0;
      foreach (refusals[k]) if (!refusals[k].dropped) return 0;
      for (int f = 0; f < NF; f++)
        if (queue[f].size() != 0 || limbo[f].size() != 0 || req_out[f]) return 0;
      return 1;
    endfunction

    // Commands of the instance not yet answered, refusals included
    function int unanswered(int f);
      int n = queue[f].size() + limbo[f].size();
      foreach (refusals[k]) if (refusals[k].inst == f && !refusals[k].may_run) n++;
      return n;
    endfunction

    // Taken or refused is still open for one of the instance's commands
    function bit has_maybe(int f);
      foreach (refusals[k]) if (refusals[k].inst == f && refusals[k].may_run) return 1;
      return 0;
    endfunction

    // A command that cannot have ended inside the engine
    function bit surely_running(cm_drbg_cmd c);
      if (c.refuse_mask != 0 || !c.visited) return 0;
      if (c.wants_seed && !c.seed_done) return 1;
      if (c.resolved && c.status == CM_DRBG_ST_OK && c.op == CM_DRBG_OP_GEN &&
          c.nbeats - c.delivered > END_EARLY)
        return 1;
      return 0;
    endfunction

    // COMMANDS
    function void cmd_close(cm_drbg_cmd c);
      int f = c.inst;
      c.id = next_id++;
      if (c.malformed()) begin
        refuse(c, CM_DRBG_ST_BAD);
        return;
      end
      if (kat_failed) begin
        refuse(c, CM_DRBG_ST_FAILED);
        return;
      end

      // FLR: certain inside, either reading next to an edge
      if (in_flr[f] && flr_fall[f] < 0 && now > flr_rise[f] + EDGE) begin
        refuse(c, CM_DRBG_ST_ABORTED);
        return;
      end
      c.may_run = 1;
      if (in_flr[f] || (flr_fall[f] >= 0 && now <= flr_fall[f] + EDGE)) c.refuse_mask[CM_DRBG_ST_ABORTED] = 1;

      // BUSY: held counts at the port bound those inside the engine
      if (held_max(f) >= 2) begin
        if (queue[f].size() >= 2 && queue[f][0].refuse_mask == 0 &&
            queue[f][1].refuse_mask == 0 && surely_running(
                queue[f][0]) && c.refuse_mask == 0) begin
          refuse(c, CM_DRBG_ST_BUSY);
          return;
        end
        c.refuse_mask[CM_DRBG_ST_BUSY] = 1;
      end

      if (c.refuse_mask != 0) begin
        refusals.push_back(c);
        count(CM_DRBG_S_CMDS, 0, 1);
      end else count(CM_DRBG_S_CMDS, 1, 1);
      if (in_flr[f] && flr_fall[f] < 0) begin
        c.in_limbo = 1;
        limbo[f].push_back(c);
      end else queue[f].push_back(c);
      advance(f);
    endfunction

    function void refuse(cm_drbg_cmd c, int status);
      c.refuse_mask = 0;
      c.refuse_mask[status] = 1;
      c.may_run = 0;
      refusals.push_back(c);
    endfunction

    // A possible refusal turned out taken, or refused
    function void settle_taken(cm_drbg_cmd c);
      if (c.refuse_mask == 0) return;
      c.refuse_mask = 0;
      count(CM_DRBG_S_CMDS, 1, 0);
      foreach (refusals[k])
        if (refusals[k] == c) begin
          refusals.delete(k);
          break;
        end
    endfunction

    function void settle_refused(cm_drbg_cmd c);
      int f = c.inst;
      if (!c.may_run) return;
      c.may_run = 0;
      count(CM_DRBG_S_CMDS, 0, -1);
      for (int k = 0; k < queue[f].size(); k++)
        if (queue[f][k] == c) begin
          queue[f].delete(k);
          break;
        end
      for (int k = 0; k < limbo[f].size(); k++)
        if (limbo[f][k] == c) begin
          limbo[f].delete(k);
          break;
        end
    endfunction

    // RUN
    // Commands of an instance run in order. Each one is run as soon as what it
    // depends on is known: the state left by the one before, and its seed.
    function void advance(int f);
      for (int k = 0; k < queue[f].size(); k++) begin
        cm_drbg_cmd c = queue[f][k];
        if (c.refuse_mask != 0) return;
        if (c.resolved) continue;
        if (!c.visited) run(f, c);
        if (c.resolved) continue;
        if (!c.seed_done) return;
        seed_outcome(f, c);
      end
    endfunction

    function void finish(cm_drbg_cmd c, int status);
      c.resolved = 1;
      c.status = status;
      c.nbeats = 1;
    endfunction

    function void run(int f, cm_drbg_cmd c);
      bit ready = state[f] == CM_DRBG_IS_READY;
      c.visited = 1;
      if (state[f] == CM_DRBG_IS_FAILED && c.op != CM_DRBG_OP_UNINST) begin
        finish(c, CM_DRBG_ST_FAILED);
        return;
      end
      case (c.op)
        CM_DRBG_OP_INST: begin
          c.wants_seed = 1;
          c.reseeds = 1;
        end
        CM_DRBG_OP_RESEED: begin
          if (!ready) begin
            finish(c, CM_DRBG_ST_NOT_INST);
            return;
          end
          c.reseeds = 1;
          c.wants_seed = 1;
        end
        CM_DRBG_OP_GEN: begin
          if (!ready) begin
            finish(c, CM_DRBG_ST_NOT_INST);
            return;
          end
          c.reseeds = c.pr || ctr[f] > interval;
          if (c.reseeds) c.wants_seed = 1;
          else if (state_read(f, c)) return;
          else begin
            c.resolved = 1;
            c.status = CM_DRBG_ST_OK;
            c.nbeats = c.count;
            ctr[f]++;
          end
        end
        default: begin
          state[f] = CM_DRBG_IS_UNINST;
          ctr[f] = 0;
          ded_pending[f] = 0;
          single_pending[f] = 0;
          finish(c, CM_DRBG_ST_OK);
        end
      endcase
    endfunction

    // The first pass of a reseed or generate reads the state, after its seed
    // has come. A double error fails the command and its seed buffer is
    // released; a single one is corrected, and the pass writes the row back.
    function bit state_read(int f, cm_drbg_cmd c);
      if (single_pending[f] != 0) begin
        count(CM_DRBG_S_ECC_SINGLE, 1, 1);
        single_pending[f] = 0;
      end
      if (ded_pending[f] == 0) return 0;
      ded_pending[f] = 0;
      finish(c, CM_DRBG_ST_FAILED);
      if (c.seed_ok) count(CM_DRBG_S_SEEDS_USED, 1, 1);
      state[f] = CM_DRBG_IS_FAILED;
      count(CM_DRBG_S_ECC_DOUBLE, 1, 1);
      if (ded_early[f] > 0) ded_early[f]--;
      else ded_err_owed[f]++;
      return 1;
    endfunction

    function void seed_outcome(int f, cm_drbg_cmd c);
      c.resolved = 1;
      c.nbeats = 1;
      if (!c.seed_ok) begin
        c.status = CM_DRBG_ST_NO_ENTROPY;
        return;
      end
      if (c.op != CM_DRBG_OP_INST && state_read(f, c)) return;
      c.status = CM_DRBG_ST_OK;
      case (c.op)
        CM_DRBG_OP_INST: begin
          state[f] = CM_DRBG_IS_READY;
          ctr[f] = 1;
          ded_pending[f] = 0;
          if (single_pending[f] != 0) count(CM_DRBG_S_ECC_SINGLE, 0, 1);
          single_pending[f] = 0;
        end
        CM_DRBG_OP_RESEED: ctr[f] = 1;
        default: begin
          ctr[f] = 2;
          c.nbeats = c.count;
        end
      endcase
    endfunction

    // ERROR INJECTION, as told by the test
    function void inject_double(int f);
      ded_pending[f]++;
    endfunction

    function void inject_single(int f);
      single_pending[f]++;
    endfunction

    // SEEDS
    function int requests_out();
      int n = 0;
      for (int f = 0; f < NF; f++) if (req_out[f] && !req_cancelled[f]) n++;
      return n;
    endfunction

    function void seed_request(int f, bit gen);
      cm_drbg_cmd c;
      if (f >= NF) begin
        check(0, $sformatf("seed request for instance %0d", f));
        return;
      end
      check(!gen_known[f] || gen != last_gen[f], $sformatf(
            "instance %0d: generation bit %0b not flipped since its last request", f, gen));
      gen_known[f] = 1;
      last_gen[f]  = gen;
      check(!req_out[f] || req_cancelled[f], $sformatf(
            "instance %0d: second seed request with one outstanding since %0d", f, req_sent[f]));

      // The request belongs to the first command still owed its seed
      for (int k = 0; k < queue[f].size(); k++) begin
        cm_drbg_cmd q = queue[f][k];
        if (q.refuse_mask != 0) begin
          settle_taken(q);
          advance(f);
        end
        if (!q.resolved && q.wants_seed && !q.seed_asked) begin
          c = q;
          break;
        end
        if (!q.resolved) break;
      end
      if (c == null && limbo[f].size() != 0 && now <= flr_rise[f] + FLR_SETTLE) begin
        for (int k = 0; k < limbo[f].size(); k++)
          if (!limbo[f][k].seed_asked) begin
            c = limbo[f][k];
            break;
          end
      end
      // A request already in the output register at the FLR still goes out
      if (c == null && in_flr[f]) begin
        req_out[f] = 1;
        req_cancelled[f] = 1;
        req_sent[f] = now;
        req_gen[f] = gen;
        req_cmd[f] = null;
        return;
      end
      check(c != null, $sformatf("instance %0d: seed request with no command wanting a seed", f));
      if (c == null) return;
      c.seed_asked = 1;
      req_out[f] = 1;
      req_cancelled[f] = c.in_limbo;
      req_sent[f] = now;
      req_gen[f] = gen;
      req_cmd[f] = c;
      ans_beats[f] = 0;
      check(requests_out() <= CM_DRBG_NBUF, $sformatf(
            "%0d seed requests outstanding, more than the %0d buffers", requests_out(),
            CM_DRBG_NBUF));
    endfunction

    function void seed_end(int f, bit ok);
      cm_drbg_cmd c = req_cmd[f];
      req_out[f] = 0;
      req_cmd[f] = null;
      if (c == null) return;
      c.seed_done = 1;
      c.seed_ok = ok;
      if (ok) seeds_taken++;
      if (!c.in_limbo) advance(f);
    endfunction

    // One beat of a seed answer
    function void seed_beat(int f, bit gen, bit last, int status);
      bit takeable;
      if (f >= NF) begin
        count(CM_DRBG_S_SEED_LATE, 1, 1);
        return;
      end
      takeable = req_out[f] && gen == req_gen[f];

      // Cancelled by an FLR: taken or dropped until the engine has seen it
      if (takeable && req_cancelled[f]) begin
        if (in_flr[f] && now <= flr_rise[f] + FLR_SETTLE) begin
          count(CM_DRBG_S_SEED_LATE, 0, 1);
          if (status != CM_DRBG_SEED_OK) count(CM_DRBG_S_SEED_FAILS, 0, 1);
          if (last) seed_end(f, 0);
          return;
        end
        takeable = 0;
      end
      if (!takeable) begin
        count(CM_DRBG_S_SEED_LATE, 1, 1);
        return;
      end

      if (status != CM_DRBG_SEED_OK) begin
        check(last, $sformatf("instance %0d: failed seed answer without last", f));
        count(CM_DRBG_S_SEED_FAILS, 1, 1);
        failed_at[f] = now;
        seed_end(f, 0);
        return;
      end
      ans_beats[f]++;
      if (!last) return;
      check(ans_beats[f] == 3, $sformatf("instance %0d: seed answer of %0d beats", f, ans_beats[f]));
      seed_end(f, 1);
    endfunction

    // TIME
    // A request ends SEED_TIMEOUT cycles after it was sent. A cancelled one
    // frees its slot once the engine has surely seen the FLR.
    function void tick(longint cycle);
      now = cycle;
      for (int f = 0; f < NF; f++) begin
        if (!req_out[f]) continue;
        if (req_cancelled[f]) begin
          if (now > flr_rise[f] + FLR_SETTLE) seed_end(f, 0);
        end else if (now > req_sent[f] + longint'(timeout)) begin
          count(CM_DRBG_S_SEED_FAILS, 1, 1);
          failed_at[f] = now;
          seed_end(f, 0);
        end
      end
    endfunction

    // FLR
    function void flr_req_rise(int f);
      in_flr[f] = 1;
      late_beats[f] = 0;
      answered_at[f].delete();
      flr_rise[f] = now;
      flr_fall[f] = -1;

      // Everything held is caught; the latest may also be taken as refused
      for (int k = 0; k < queue[f].size(); k++) begin
        cm_drbg_cmd c = queue[f][k];
        c.in_limbo = 1;
        if (c.close_cycle >= now - EDGE && !c.refuse_mask[CM_DRBG_ST_ABORTED]) begin
          if (c.refuse_mask == 0) begin
            refusals.push_back(c);
            count(CM_DRBG_S_CMDS, -1, 0);
          end
          c.refuse_mask[CM_DRBG_ST_ABORTED] = 1;
        end
        limbo[f].push_back(c);
      end
      queue[f].delete();
      if (req_out[f]) req_cancelled[f] = 1;

      // A failure the engine has not reported yet is never counted
      if (failed_at[f] >= 0 && now - failed_at[f] <= FLR_SETTLE) count(CM_DRBG_S_SEED_FAILS, -1, 0);
      failed_at[f] = -1;
      state[f] = CM_DRBG_IS_UNINST;
      ctr[f] = 0;
    endfunction

    // Refusals closed just before the fall may have been taken after all
    function void flr_req_fall(int f);
      flr_fall[f] = now;
      foreach (refusals[k]) begin
        cm_drbg_cmd c = refusals[k];
        if (c.inst != f || c.may_run || c.refuse_mask != (8'd1 << CM_DRBG_ST_ABORTED)) continue;
        if (c.close_cycle < now - EDGE || c.close_cycle <= flr_rise[f] + EDGE) continue;
        c.may_run = 1;
        count(CM_DRBG_S_CMDS, 0, 1);
        queue[f].push_back(c);
      end
      advance(f);
    endfunction

    function void flr_done_rise(int f);
      count(CM_DRBG_S_FLRS, 1, 1);
      check(!(rsp_open && cur != null && cur.in_limbo && cur.inst == f), $sformatf(
            "flr_done[%0d] rose with a response of the instance still open", f));
      for (int k = 0; k < limbo[f].size(); k++) begin
        cm_drbg_cmd c = limbo[f][k];
        if (c.seed_ok) count(CM_DRBG_S_SEEDS_USED, 0, 1);
        c.dropped = 1;
      end
      limbo[f].delete();
      ded_pending[f] = 0;
      single_pending[f] = 0;
      state[f] = CM_DRBG_IS_UNINST;
      ctr[f] = 0;
    endfunction

    function void flr_done_fall(int f);
      in_flr[f] = 0;
    endfunction

    // RESPONSES
    function int find_refusal(int f6, int tag);
      foreach (refusals[k]) if (refusals[k].inst == f6 && refusals[k].tag == tag) return k;
      return -1;
    endfunction

    function void rsp_beat(int f6, int tag, bit last, int status, bit [127:0] data,
                           longint presented);
      cm_drbg_cmd c;
      if (!rsp_open) begin
        int k = find_refusal(f6, tag);
        if (k >= 0 && last && refusals[k].refuse_mask[status]) begin
          c = refusals[k];
          refusals.delete(k);
          check(data == 0, $sformatf("refusal %s of %s carries data", status_name(status),
                                     c.describe()));
          count(stat_of_status(status), 1, 1);
          refusals_seen++;
          responses++;
          if (c.may_run) begin
            settle_refused(c);
            advance(c.inst);
          end
          return;
        end
        if (k >= 0 && !refusals[k].may_run) begin
          check(0, $sformatf("%s: %s beat (last %0b), expected a refusal in %b", refusals[k].describe(
                             ), status_name(status), last, refusals[k].refuse_mask));
          refusals.delete(k);
          return;
        end
        if (f6 >= NF) begin
          check(0, $sformatf("response for instance %0d tag %0d that no command asked for", f6,
                             tag));
          return;
        end
        c = head_for(f6, tag, presented);
        if (c == null) return;
        rsp_open  = 1;
        cur       = c;
        cur_inst  = f6;
        cur_tag   = tag;
        cur_beats = 0;
      end

      check(f6 == cur_inst && tag == cur_tag, $sformatf(
            "beat of instance %0d tag %0d inside the response of instance %0d tag %0d", f6, tag,
            cur_inst, cur_tag));
      c = cur;
      cur_beats++;
      if (c.resolved && !(c.op == CM_DRBG_OP_GEN && c.status == CM_DRBG_ST_OK))
        check(data == 0, $sformatf("%s: data on a beat without data", c.describe()));

      // An FLR ends a started response with one ABORTED beat
      if (status == CM_DRBG_ST_ABORTED) begin
        check(c.in_limbo && cur_beats > 1 && last && data == 0, $sformatf(
              "%s: ABORTED beat %0d (last %0b) outside an FLR end", c.describe(), cur_beats, last));
        end_response(c, status);
        return;
      end
      if (c.in_limbo && presented > flr_rise[c.inst] + FLR_SETTLE && cur_beats > 1) late_beat(c, presented);

      if (c.resolved && c.op == CM_DRBG_OP_GEN && c.status == CM_DRBG_ST_OK) begin
        check(status == CM_DRBG_ST_OK && last == (cur_beats == c.nbeats), $sformatf(
              "%s: beat %0d of %0d is %s with last %0b", c.describe(), cur_beats, c.nbeats,
              status_name(status), last));
        c.delivered++;
        data_beats++;
        count(CM_DRBG_S_BLOCKS, 1, 1);
      end else if (c.resolved) begin
        check(last && status == c.status, $sformatf("%s: got %s (last %0b), expected %s",
                                                      c.describe(), status_name(status), last,
                                                      status_name(c.status)));
      end else begin
        // Only an FLR leaves a command unresolved at its response
        check(c.in_limbo, $sformatf("%s: answered %s before the model could resolve it",
                                    c.describe(), status_name(status)));
        if (c.op == CM_DRBG_OP_GEN && status == CM_DRBG_ST_OK) begin
          c.delivered++;
          data_beats++;
          count(CM_DRBG_S_BLOCKS, 1, 1);
        end
      end
      if (last || cur_beats > CM_DRBG_MAX_COUNT) end_response(c, status);
    endfunction

    // Beats that were in the output stage when the FLR took hold still go out
    function void late_beat(cm_drbg_cmd c, longint presented);
      late_beats[c.inst]++;
      check(late_beats[c.inst] <= OUT_STAGE, $sformatf(
            "%s: beat presented at %0d, %0d cycles into the FLR, beyond the output stage",
            c.describe(), presented, presented - flr_rise[c.inst]));
    endfunction

    // The first command of the instance still owed a response
    function cm_drbg_cmd head_for(int f, int tag, longint presented);
      cm_drbg_cmd c;
      while (limbo[f].size() != 0) begin
        c = limbo[f][0];
        if (c.tag == tag) begin
          settle_taken(c);
          if (presented > flr_rise[f] + FLR_SETTLE) late_beat(c, presented);
          return c;
        end
        check(c.refuse_mask != 0 || !c.seed_asked, $sformatf(
              "%s: skipped by the response of tag %0d", c.describe(), tag));
        limbo[f].pop_front();
        if (c.refuse_mask == 0) c.dropped = 1;
      end
      while (queue[f].size() != 0) begin
        c = queue[f][0];
        if (c.tag == tag) begin
          settle_taken(c);
          advance(f);
          return c;
        end
        if (c.refuse_mask == 0) break;
        settle_refused(c);
        advance(f);
      end
      check(0, $sformatf("instance %0d: response of tag %0d, expected %s", f, tag,
                         queue[f].size() ? queue[f][0].describe() : "none"));
      return null;
    endfunction

    function void end_response(cm_drbg_cmd c, int status);
      int f = c.inst;
      rsp_open = 0;
      cur = null;
      responses++;
      count(stat_of_status(status), 1, 1);
      if (c.seed_ok && (status == CM_DRBG_ST_OK || c.delivered > 0))
        count(CM_DRBG_S_SEEDS_USED, 1, 1);
      if (c.in_limbo) begin
        for (int k = 0; k < limbo[f].size(); k++)
          if (limbo[f][k] == c) begin
            limbo[f].delete(k);
            break;
          end
        return;
      end
      check(queue[f].size() != 0 && queue[f][0] == c, $sformatf("%s: answered out of order",
                                                                 c.describe()));
      void'(queue[f].pop_front());
      answered_at[f].push_back(now);
      advance(f);
    endfunction

    // ERROR EVENTS
    function void err_event(int inst, int cause);
      if (cause == CM_DRBG_ERR_KAT && inst == CM_DRBG_KAT_INST && kat_err_owed > 0) begin
        kat_err_owed--;
        return;
      end
      if (cause == CM_DRBG_ERR_DED && inst < NF) begin
        if (ded_err_owed[inst] > 0) begin
          ded_err_owed[inst]--;
          return;
        end
        if (ded_pending[inst] > 0) begin
          ded_early[inst]++;
          return;
        end
      end
      check(0, $sformatf("error event cause %0d instance %0d not expected", cause, inst));
    endfunction

    // Possible refusals whose commands an FLR dropped were taken after all
    function void settle_dropped();
      for (int k = refusals.size() - 1; k >= 0; k--) begin
        cm_drbg_cmd c = refusals[k];
        if (!c.dropped) continue;
        refusals.delete(k);
        c.refuse_mask = 0;
        count(CM_DRBG_S_CMDS, 1, 0);
      end
    endfunction

    // What is still owed, for a failed drain
    function void dump();
      foreach (refusals[k])
        $display("  refusal owed: %s, statuses %b, may run %0b", refusals[k].describe(),
                 refusals[k].refuse_mask, refusals[k].may_run);
      for (int f = 0; f < NF; f++) begin
        for (int k = 0; k < queue[f].size(); k++)
          $display("  held: %s, resolved %0b status %s, seed wanted %0b asked %0b done %0b",
                   queue[f][k].describe(), queue[f][k].resolved, status_name(queue[f][k].status),
                   queue[f][k].wants_seed, queue[f][k].seed_asked, queue[f][k].seed_done);
        for (int k = 0; k < limbo[f].size(); k++)
          $display("  caught by an FLR: %s", limbo[f][k].describe());
        if (req_out[f]) $display("  instance %0d: seed request outstanding since %0d", f, req_sent[f]);
      end
    endfunction

    function void final_checks();
      settle_dropped();
      check(!rsp_open, "a response is still open");
      foreach (refusals[k]) check(0, $sformatf("%s: refusal never delivered", refusals[k].describe()));
      for (int f = 0; f < NF; f++) begin
        for (int k = 0; k < queue[f].size(); k++) check(0, $sformatf("%s: never answered", queue[f][k].describe()));
        check(ded_err_owed[f] == 0, $sformatf("instance %0d: %0d double-error events missing", f,
                                              ded_err_owed[f]));
      end
      check(kat_err_owed == 0, $sformatf("%0d self-test error events missing", kat_err_owed));
    endfunction
  endclass

endpackage
