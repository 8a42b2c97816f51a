module cm_drbg_seed_src
  import cm_drbg_model_pkg::*;
#(
    parameter string LOG = "drbg_seed.log"
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         seed_req_valid,
    output logic         seed_req_ready,
    input  logic [  5:0] seed_req_instance,
    input  logic         seed_req_gen,
    output logic         seed_rsp_valid,
    input  logic         seed_rsp_ready,
    output logic [  5:0] seed_rsp_instance,
    output logic         seed_rsp_gen,
    output logic [127:0] seed_rsp_data,
    output logic         seed_rsp_last,
    output logic [  1:0] seed_rsp_status
);

  // Answers keep this far from the timeout, where the engine may judge either way
  localparam int MARGIN = 4;

  // CONTROLS
  int unsigned lat_min = 4;
  int unsigned lat_max = 60;
  int unsigned ready_pct = 100;
  int unsigned empty_permille = 0;
  int unsigned unhealthy_permille = 0;
  int unsigned reset_permille = 0;
  int unsigned late_permille = 0;
  int unsigned late_next_permille = 0;
  int unsigned silent_permille = 0;
  int unsigned timeout = 4096;  // the engine's SEED_TIMEOUT, as the bench set it
  int plan[NF][$];  // kinds for the next requests of each instance, ahead of the draws
  bit flush = 0;  // answers held for the next request go now

  // RECORD
  int epoch = 0;
  int seq[NF];  // requests of each instance this epoch
  int answers = 0;
  int late_answers = 0;
  int failed_answers = 0;

  typedef struct {
    int inst;
    bit gen;
    int seq;
    int kind;
    longint sent;
    longint due;
  } pending_t;

  pending_t pending[$];
  pending_t active;
  bit sending = 0;
  int beat = 0;
  longint first_beat;
  bit [383:0] seed;
  int log_fd;
  longint cycle = 0;
  bit in_reset = 0;

  // Newest request of each instance, for the generation-bit rule
  int newest_seq[NF];
  bit newest_gen[NF];
  int answered_seq[NF];  // newest request answered

  initial begin
    log_fd = $fopen(LOG, "w");
    seed_req_ready = 1'b0;
    seed_rsp_valid = 1'b0;
    seed_rsp_instance = '0;
    seed_rsp_gen = 1'b0;
    seed_rsp_data = '0;
    seed_rsp_last = 1'b0;
    seed_rsp_status = '0;
    for (int f = 0; f < NF; f++) begin
      seq[f] = 0;
      newest_seq[f] = -1;
      answered_seq[f] = -1;
    end
  end

  function automatic void close_log();
    $fwrite(log_fd, "END %0d\n", cycle);
    $fclose(log_fd);
  endfunction

  function automatic bit busy();
    return sending || pending.size() != 0;
  endfunction

  function automatic int pick_kind(int f);
    int unsigned roll;
    if (plan[f].size() != 0) return plan[f].pop_front();
    roll = $urandom_range(999);
    if (roll < empty_permille) return ANS_EMPTY;
    roll -= empty_permille;
    if (roll < unhealthy_permille) return ANS_UNHEALTHY;
    roll -= unhealthy_permille;
    if (roll < reset_permille) return ANS_RESET;
    roll -= reset_permille;
    if (roll < late_permille) return ANS_LATE;
    roll -= late_permille;
    if (roll < late_next_permille) return ANS_LATE_NEXT;
    roll -= late_next_permille;
    if (roll < silent_permille) return ANS_SILENT;
    return ANS_OK;
  endfunction

  function automatic longint late_due(longint sent);
    return sent + longint'(timeout) + MARGIN + $urandom_range(lat_max, lat_min);
  endfunction

  // An answer must end clear of the timeout margin; one that can no longer
  // end in time waits until it is surely late.
  function automatic bit startable(pending_t p);
    int beats = (p.kind == ANS_OK || p.kind == ANS_LATE || p.kind == ANS_LATE_NEXT) ? 3 : 1;
    longint last = cycle + beats - 1;
    if (p.due > cycle) return 0;
    if (p.kind == ANS_LATE_NEXT && !flush && newest_seq[p.inst] == p.seq &&
        cycle < p.sent + 4 * longint'(timeout) + 4000)
      return 0;
    return last - p.sent <= longint'(timeout) - MARGIN || last - p.sent >= longint'(timeout) + MARGIN;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (!in_reset) begin
        epoch++;
        for (int f = 0; f < NF; f++) begin
          seq[f] = 0;
          newest_seq[f] = -1;
          answered_seq[f] = -1;
        end
      end
      in_reset = 1;
      pending.delete();
      sending = 0;
      seed_rsp_valid <= 1'b0;
      seed_req_ready <= 1'b0;
    end else begin
      in_reset = 0;

      // Requests taken in the cycle that ended
      if (seed_req_valid && seed_req_ready) begin
        pending_t p;
        int f;
        f = seed_req_instance;
        p.inst = f;
        p.gen = seed_req_gen;
        p.seq = (f < NF) ? seq[f] : 0;
        p.sent = cycle - 1;
        p.kind = (f < NF) ? pick_kind(f) : ANS_SILENT;
        p.due = p.sent + $urandom_range(lat_max, lat_min);
        if (p.kind == ANS_LATE || p.kind == ANS_LATE_NEXT) p.due = late_due(p.sent);
        $fwrite(log_fd, "Q %0d %0d %0d %0d %0d\n", epoch, p.sent, f, p.gen, p.seq);
        if (f < NF) begin
          seq[f]++;
          newest_seq[f] = p.seq;
          newest_gen[f] = p.gen;
          if (p.kind != ANS_SILENT) pending.push_back(p);
        end
      end

      // Beat taken in the cycle that ended
      if (sending && seed_rsp_valid && seed_rsp_ready) begin
        if (beat == 0) first_beat = cycle - 1;
        beat++;
        if (seed_rsp_last) begin
          answers++;
          if (cycle - 1 - active.sent > longint'(timeout)) late_answers++;
          if (seed_rsp_status != CM_DRBG_SEED_OK) failed_answers++;
          $fwrite(log_fd, "A %0d %0d %0d %0d %0d %0d %0d %s %h\n", epoch, first_beat, cycle - 1,
                  active.inst, active.gen, active.seq, seed_rsp_status,
                  (cycle - 1 - active.sent > longint'(timeout)) ? "late" : "timely",
                  (seed_rsp_status == CM_DRBG_SEED_OK) ? seed : 384'd0);
          sending = 0;
        end
      end

      // Next answer: the earliest due one that may go now
      if (!sending) begin
        int pick;
        pick = -1;
        foreach (pending[k]) begin
          // The generation bit cannot tell this answer from one for a request
          // two back, so an answer that stale is never sent, nor one older
          // than an answer already sent for its instance
          if ((newest_seq[pending[k].inst] >= pending[k].seq + 2 &&
               newest_gen[pending[k].inst] == pending[k].gen) ||
              answered_seq[pending[k].inst] > pending[k].seq) begin
            pending.delete(k);
            break;
          end
          if (startable(pending[k]) && (pick < 0 || pending[k].due < pending[pick].due)) pick = k;
        end
        if (pick >= 0) begin
          active = pending[pick];
          pending.delete(pick);
          answered_seq[active.inst] = active.seq;
          sending = 1;
          beat = 0;
          for (int w = 0; w < 12; w++) seed[32*w+:32] = $urandom();
        end
      end

      if (sending) begin
        seed_rsp_valid <= 1'b1;
        seed_rsp_instance <= 6'(active.inst);
        seed_rsp_gen <= active.gen;
        case (active.kind)
          ANS_EMPTY: seed_rsp_status <= CM_DRBG_SEED_EMPTY;
          ANS_UNHEALTHY: seed_rsp_status <= CM_DRBG_SEED_UNHEALTHY;
          ANS_RESET: seed_rsp_status <= CM_DRBG_SEED_RESET;
          default: seed_rsp_status <= CM_DRBG_SEED_OK;
        endcase
        if (active.kind == ANS_EMPTY || active.kind == ANS_UNHEALTHY || active.kind == ANS_RESET) begin
          seed_rsp_data <= '0;
          seed_rsp_last <= 1'b1;
        end else begin
          seed_rsp_data <= seed[383-128*beat-:128];
          seed_rsp_last <= beat == 2;
        end
      end else begin
        seed_rsp_valid <= 1'b0;
        seed_rsp_last  <= 1'b0;
      end
      seed_req_ready <= $urandom_range(99) < ready_pct;
    end
  end

endmodule
