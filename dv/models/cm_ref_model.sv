typedef class cm_host_mem;
typedef class cm_err_exp;
typedef class cm_seed_req;

// What a test knows of the sources while it sends seed requests
typedef enum int {
  SEED_HEALTH_ANY,  // states may change, so UNHEALTHY is possible
  SEED_HEALTH_UP,  // a source stays HEALTHY
  SEED_HEALTH_DOWN  // no source is HEALTHY
} seed_health_e;

class cm_expect;
  cm_req            req;
  bit               np;
  bit        [ 2:0] status;
  bit               with_data;
  bit               check_bc_la;
  bit        [11:0] bc;
  bit        [ 6:0] la;
  bit               check_cid;
  bit        [15:0] cid;

  // Arrived next to an FLR edge, so a UR for the FLR is also a right answer
  bit               flr_either;
  cm_err_exp        flr_error;

  // Entropy-window read
  bit               window;
  int               held_func;  // held-capable reads of the function outstanding at arrival
  int               held_all;
  int               limit_low;
  int               limit_high;
  int               flr_mark;  // FLRs of the function begun before arrival
  int               zero_mark;  // last zeroize go covering the function before arrival
  bit               zero_open;  // that zeroize was not known to be over at arrival

  // Window completion as seen on TX
  bit               seen;
  bit               busy;
  bit               expired;
  bit               reset;
  int               bytes;
  longint           first_cycle;

  // Register read, per DW: checked bits, value, upper bound (-1 for none)
  bit        [31:0] reg_mask                                                                [2];
  bit        [31:0] reg_value                                                               [2];
  longint           reg_max                                                                 [2];

  // Register read the host memory checks, per DW
  bit               host_read                                                               [2];
  bit        [15:0] host_off                                                                [2];
  longint           host_low                                                                [2];
  bit        [31:0] host_mask                                                               [2];
  bit        [31:0] host_value                                                              [2];
  bit               host_flr;
endclass

class cm_err_exp;
  cm_req req;
  int func;
  int err_type;
  int alt_type = -1;  // the other right type, for a request next to an FLR edge
  bit optional;  // the record follows only if the design took the FLR answer
  bit [127:0] hdr;
endclass

class cm_ref_model;
  // SIDEBAND
  bit [15:0] pf_rid;
  bit [15:0] first_vf_offset;
  bit [15:0] vf_stride;
  bit vf_enable;
  int num_vfs;

  // REGISTERS
  bit [31:0] pool_cfg[CM_NFUNC];
  bit [31:0] hrt_cfg[CM_NFUNC];
  bit [31:0] hrt_cfg_prev[CM_NFUNC];
  bit [31:0] atc_timeout;

  // TRAFFIC SEEN SINCE RESET
  int held_func[CM_NFUNC];  // window reads of 2 DW or more awaiting completion
  int held_all;
  int window_reads[CM_NFUNC];  // window reads accepted
  int window_cpls[CM_NFUNC];  // window completions seen
  int busy_cpls[CM_NFUNC];
  int busy_total;
  int expired_cpls;
  int words_seen[CM_NFUNC];
  int err_records;
  int ovf_records;
  bit quiescent;  // nothing in flight, so counters are exact

  // RINGS AND MSI-X, kept by the host memory of the controller model
  cm_host_mem host_mem;
  bit ring_fed[CM_NFUNC];  // pool words also leave in ring entries
  int ded_expected[CM_NFUNC];  // double errors the test injected

  // FLR, as told by the test. The design sees flr_req some cycles after the
  // test drives it, and RX decode judges a request some cycles after it
  // arrives, so around each edge the test opens a window in which a request
  // may be answered as in FLR or not.
  bit in_flr[CM_NFUNC];
  int flr_starts[CM_NFUNC];
  bit flr_either[CM_NFUNC];

  // ZEROIZE, as far as POOL_ZERO traffic shows it. Gos are numbered from 1.
  // A poll that reads busy clear ends every go that arrived before it.
  bit [31:0] pool_zero;  // function and all fields
  int zero_gos;
  int zero_last_go[CM_NFUNC];
  int zero_done_go;
  cm_expect zero_polls[$];

  // No digest reaches any pool in this test, so every held read expires
  bit pools_empty;
  cm_expect window_log[$];

  // SEEDS
  seed_health_e seed_health = SEED_HEALTH_ANY;
  cm_seed_req seed_holder[CM_NFUNC];  // request held, or perhaps held, and not yet answered
  bit seed_ded[CM_NFUNC];  // the test puts double errors where a seed may take them
  int seeds_ok[CM_NFUNC];  // FN_SEEDS
  int seed_takes[CM_NFUNC];  // 16 words each in FN_WORDS

  function new();
    reset();
  endfunction

  function void reset();
    for (int f = 0; f < CM_NFUNC; f++) begin
      pool_cfg[f]     = 32'h4008;
      hrt_cfg[f]      = CM_HRT_LIMIT_DEF;
      hrt_cfg_prev[f] = CM_HRT_LIMIT_DEF;
      held_func[f]    = 0;
      window_reads[f] = 0;
      window_cpls[f]  = 0;
      busy_cpls[f]    = 0;
      words_seen[f]   = 0;
      in_flr[f]       = 0;
      flr_either[f]   = 0;
      ring_fed[f]     = 0;
      ded_expected[f] = 0;
      zero_last_go[f] = 0;
      seed_holder[f]  = null;
      seed_ded[f]     = 0;
      seeds_ok[f]     = 0;
      seed_takes[f]   = 0;
    end
    pool_zero    = 0;
    zero_gos     = 0;
    zero_done_go = 0;
    zero_polls.delete();
    atc_timeout  = CM_ATC_TIMEOUT_DEF;
    held_all     = 0;
    busy_total   = 0;
    expired_cpls = 0;
    err_records  = 0;
    ovf_records  = 0;
  endfunction

  function bit [15:0] rid_of(int f);
    if (f == 0) return pf_rid;
    return pf_rid + first_vf_offset + 16'(f - 1) * vf_stride;
  endfunction

  function bit exists(int f);
    if (f == 0) return 1;
    return f <= CM_NVF && vf_enable && f <= num_vfs;
  endfunction

  // FLR
  // A PF FLR resets every VF as well, and the global registers of the pool
  // manager, the tracker and function control
  function void flr_begin(int f);
    if (host_mem != null) host_mem.flr_begin(f);
    in_flr[f] = 1;
    flr_starts[f]++;
    window_reads[f] = 0;
    window_cpls[f]  = 0;
    busy_cpls[f]    = 0;
    words_seen[f]   = 0;
    seeds_ok[f]     = 0;
    seed_takes[f]   = 0;
    if (f != 0) return;
    for (int g = 1; g < CM_NFUNC; g++) flr_begin(g);
    for (int g = 0; g < CM_NFUNC; g++) begin
      pool_cfg[g]     = 32'h4008;
      hrt_cfg[g]      = CM_HRT_LIMIT_DEF;
      hrt_cfg_prev[g] = CM_HRT_LIMIT_DEF;
    end
    atc_timeout  = CM_ATC_TIMEOUT_DEF;
    pool_zero    = 0;
    busy_total   = 0;
    expired_cpls = 0;
    err_records  = 0;
    ovf_records  = 0;
  endfunction

  function void flr_end(int f);
    if (host_mem != null) host_mem.flr_end(f);
    in_flr[f] = 0;
    if (f == 0) for (int g = 1; g < CM_NFUNC; g++) in_flr[g] = 0;
  endfunction

  // A request next to an FLR edge got the FLR answer after all
  function void flr_refused(cm_expect e);
    if (!e.window) return;
    e.window = 0;
    if (e.req.len >= 2) begin
      held_func[e.req.func]--;
      held_all--;
    end
  endfunction

  // The reset flag is legal for a read whose function entered FLR, and for a
  // read of 2 DW or more that a zeroize of its pool may have met
  function bit reset_flag_ok(cm_expect e);
    int f = e.req.func;
    if (in_flr[f] || flr_starts[f] != e.flr_mark) return 1;
    return e.req.len >= 2 && (e.zero_open || zero_last_go[f] != e.zero_mark);
  endfunction

  // ZEROIZE
  function void zero_go(bit [31:0] data, bit [3:0] be);
    pool_zero = merge(pool_zero, data, be) & (32'h3F | (32'h1 << CM_POOL_ZERO_ALL));
    if (!be[1] || !data[CM_POOL_ZERO_GO]) return;
    if (!pool_zero[CM_POOL_ZERO_ALL] && pool_zero[5:0] >= CM_NFUNC) return;
    zero_gos++;
    if (pool_zero[CM_POOL_ZERO_ALL]) for (int g = 0; g < CM_NFUNC; g++) zero_last_go[g] = zero_gos;
    else zero_last_go[pool_zero[5:0]] = zero_gos;
  endfunction

  // A poll answered UR next to an FLR edge has no payload, so it tells nothing
  function void zero_polls_update();
    cm_expect left[$];
    foreach (zero_polls[i]) begin
      cm_expect p = zero_polls[i];
      if (p.req.dropped) continue;
      if (!p.req.done) left.push_back(p);
      else if (p.status == CM_CPL_SC && p.with_data && !p.req.first_dw[CM_POOL_ZERO_BUSY] &&
               p.zero_mark > zero_done_go)
        zero_done_go = p.zero_mark;
    end
    zero_polls = left;
  endfunction

  function bit [15:0] offset_of(int f, bit [63:0] addr);
    return (f == 0) ? addr[15:0] : {2'b00, addr[13:0]};
  endfunction

  // MAP
  function bit mapped(int f, bit [15:0] off);
    if (off <= CM_FN_MSGS || off == CM_FN_SEEDS) return 1;
    if (off >= CM_RING_BASE_LO && off <= CM_RING_SHUTDOWNS) return f != 0;
    if (off >= 16'h1000 && off < 16'h2000) return 1;
    if (off >= 16'h2000 && off < 16'h2020) return 1;
    if (off >= 16'h3000 && off < 16'h3008) return 1;
    if (f != 0) return 0;
    if (off >= 16'h4000 && off <= 16'h400C) return 1;
    if (off >= 16'h4400 && off <= 16'h4408) return 1;
    if (off >= 16'h4410 && off <= 16'h444C) return 1;
    if (off >= 16'h4500 && off <= 16'h450C) return 1;
    if (off >= 16'h4600 && off <= 16'h4608) return 1;
    if (off >= CM_POOL_CFG && off <= CM_POOL_CFG + 4 * CM_NVF) return 1;
    if (off >= CM_HRT_CFG && off <= CM_HRT_CFG + 4 * CM_NVF) return 1;
    if (off == CM_HRT_BUSY || off == CM_HRT_EXPIRED) return 1;
    if (off >= CM_ATC_TIMEOUT && off <= CM_ATC_SWEEPS) return 1;
    return 0;
  endfunction

  // REGISTER READS
  function void reg_expect(int f, bit [15:0] off, output bit [31:0] mask, output bit [31:0] value,
                           output longint max);
    mask  = 0;
    value = 0;
    max   = -1;
    case (off)
      CM_FN_ID: begin
        mask  = 32'hFFFF_FFFF;
        value = {rid_of(f), 10'd0, 6'(f)};
      end
      CM_FN_LEVEL: begin
        mask = 32'hFFFF_FC00;
        max  = CM_POOL_WORDS;
      end
      CM_FN_DED: if (ded_expected[f] == 0) mask = 32'hFFFF_FFFF;
      CM_FN_HEALTH: mask = 32'hFFFF_FF00;
      CM_FN_READS: max = window_reads[f];
      CM_FN_BUSY: max = window_reads[f];
      CM_FN_HELD: begin
        mask = 32'hFFFF_FFF0;
        max  = CM_HRT_LIMIT_MAX;
      end
      CM_FN_WORDS: ;
      default: ;
    endcase
    if (quiescent) exact_counter(f, off, mask, value, max);
    if (f != 0) return;
    if (off >= CM_POOL_CFG && off <= CM_POOL_CFG + 4 * CM_NVF) begin
      mask  = 32'hFFFF_FFFF;
      value = pool_cfg[(off-CM_POOL_CFG)/4];
    end else if (off >= CM_HRT_CFG && off <= CM_HRT_CFG + 4 * CM_NVF) begin
      mask  = 32'hFFFF_FFFF;
      value = hrt_cfg[(off-CM_HRT_CFG)/4];
    end else begin
      case (off)
        CM_GLB_ID: begin
          mask  = 32'hFFFF_FFFF;
          value = CM_GLB_ID_VALUE;
        end
        CM_GLB_VF: begin
          mask  = 32'hFFFF_FFFF;
          value = {22'd0, 1'b0, vf_enable, 2'b00, 6'(num_vfs)};
        end
        CM_SRC_CTRL, CM_CND_CTRL: mask = 32'hFFFF_FFFF;
        CM_SRC_STATE: mask = 32'hFFFF_FF00;
        CM_SRC_EVENT: mask = 32'hFFFF_FFF0;
        CM_CND_STATUS: mask = 32'hFFFF_FFF0;
        CM_POOL_ZERO: mask = 32'hFFFE_FCC0;
        CM_POOL_DED: if (ded_expected.sum() == 0) mask = 32'hFFFF_FFFF;
        CM_ATC_TIMEOUT: begin
          mask  = 32'hFFFF_FFFF;
          value = atc_timeout;
        end
        default: ;
      endcase
    end
  endfunction

  function void exact_counter(int f, bit [15:0] off, inout bit [31:0] mask, inout bit [31:0] value,
                              inout longint max);
    int hit = 1;
    case (off)
      CM_FN_READS: value = window_cpls[f];
      CM_FN_BUSY: value = busy_cpls[f];
      CM_FN_WORDS:
      if (ring_fed[f] || seed_ded[f]) hit = 0;
      else value = words_seen[f] + CM_SEED_TAKE_WORDS * seed_takes[f];
      CM_FN_SEEDS: value = seeds_ok[f];
      CM_FN_HELD: value = 0;
      default: hit = 0;
    endcase
    if (f == 0 && !hit) begin
      hit = 1;
      case (off)
        CM_HRT_BUSY: value = busy_total;
        CM_HRT_EXPIRED: value = expired_cpls;
        CM_GLB_ERR_SENT: value = err_records;
        CM_GLB_ERR_OVF: value = ovf_records;
        default: hit = 0;
      endcase
    end
    if (hit) begin
      mask = 32'hFFFF_FFFF;
      max  = -1;
    end
  endfunction

  // REGISTER WRITES
  function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] be);
    for (int b = 0; b < 4; b++) if (be[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function int clamp(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function void reg_write(int f, bit [15:0] off, bit [31:0] data, bit [3:0] be);
    bit [31:0] merged;
    int index;
    if (host_mem != null) host_mem.reg_write(f, off, data, be);
    if (f != 0) return;
    if (off >= CM_POOL_CFG && off <= CM_POOL_CFG + 4 * CM_NVF) begin
      index = (off - CM_POOL_CFG) / 4;
      merged = merge(pool_cfg[index], data, be);
      pool_cfg[index] = {
        17'd0,
        7'(clamp(merged[14:8], CM_CAP_MIN, CM_CAP_MAX)),
        4'd0,
        4'(clamp(merged[3:0], CM_WEIGHT_MIN, CM_WEIGHT_MAX))
      };
    end else if (off >= CM_HRT_CFG && off <= CM_HRT_CFG + 4 * CM_NVF) begin
      index = (off - CM_HRT_CFG) / 4;
      merged = merge(hrt_cfg[index], data, be);
      hrt_cfg_prev[index] = hrt_cfg[index];
      hrt_cfg[index] = clamp(merged[3:0], CM_HRT_LIMIT_MIN, CM_HRT_LIMIT_MAX);
    end else if (off == CM_POOL_ZERO) begin
      zero_go(data, be);
    end else if (off == CM_ATC_TIMEOUT) begin
      merged = merge(atc_timeout, data, be);
      atc_timeout =
          clamp(merged[CM_ATC_TIMEOUT_W-1:0], CM_ATC_TIMEOUT_MIN, (1 << CM_ATC_TIMEOUT_W) - 1);
    end
  endfunction

  // PREDICTION AT ARRIVAL
  // Byte enables may have holes only in 1-DW and QW-aligned 2-DW requests
  function bit bad_byte_enables(cm_req r);
    if (r.len == 1) return r.lbe != 0;
    if (r.fbe == 0 || r.lbe == 0) return 1;
    if (r.len == 2 && !r.addr[2]) return 0;
    return !(r.fbe inside {4'b1111, 4'b1110, 4'b1100, 4'b1000}) ||
        !(r.lbe inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});
  endfunction

  function cm_expect accept(cm_req r, ref cm_err_exp errors[$]);
    cm_expect e = new();
    bit mem;
    bit [15:0] off;
    int region;
    int err_type;
    bit refused;

    zero_polls_update();
    e.req = r;
    e.np = r.is_np();
    e.flr_mark = flr_starts[r.func];
    e.zero_mark = zero_last_go[r.func];
    e.zero_open = zero_last_go[r.func] > zero_done_go;
    e.check_cid = exists(r.func) && !in_flr[r.func];
    e.cid = rid_of(r.func);
    mem = r.kind == REQ_MRD || r.kind == REQ_MWR;
    off = offset_of(r.func, r.addr);
    region = off[15:12];
    e.bc = r.byte_count();
    e.la = cm_lower_addr(r.addr, r.fbe);
    e.check_bc_la = mem;
    err_type = -1;

    // Checks in the order of the error table
    if (r.has_data() && r.extra_beats != 0) err_type = CM_ERR_MALFORMED;
    else if (mem && (r.addr[11:0] + r.len * 4 > 4096)) err_type = CM_ERR_MALFORMED;
    else if (mem && bad_byte_enables(r)) err_type = CM_ERR_MALFORMED;
    else if (r.prefixes != 0) err_type = CM_ERR_UR;
    else if (r.ep) err_type = CM_ERR_POISONED;
    else if (!mem && !(r.kind == REQ_MSG && r.msg_code == CM_MSG_INV_REQ)) err_type = CM_ERR_UR;
    e.flr_either = err_type < 0 && exists(r.func) && flr_either[r.func];
    refused = !exists(r.func) || (in_flr[r.func] && !e.flr_either);
    if (err_type < 0) begin
      if (refused) err_type = CM_ERR_UR;
      else if (region == 1 && (r.kind == REQ_MWR || r.len > CM_RD_MAX_DW)) err_type = CM_ERR_CA;
      else if ((region == 2 || region == 3) && !(r.len == 1 ||
                                                  (r.len == 2 && r.fbe == 4'hF && r.lbe == 4'hF)))
        err_type = CM_ERR_CA;
      else if ((region == 0 || region >= 4) && r.len > 2) err_type = CM_ERR_CA;
      else if (region != 1 && r.len == 2 && mapped(r.func, off) != mapped(r.func, off + 4)) begin
        // The owned DW of a partly unmapped write is still written
        err_type = CM_ERR_UR;
        if (r.kind == REQ_MWR && mapped(r.func, off)) reg_write(r.func, off, r.data[0], r.fbe);
        else if (r.kind == REQ_MWR) reg_write(r.func, off + 4, r.data[1], r.lbe);
      end else if (!mapped(r.func, off)) err_type = CM_ERR_UR;
    end

    if (err_type == CM_ERR_MALFORMED) e.check_bc_la = 0;
    if (err_type >= 0) begin
      cm_err_exp x = new();
      x.req = r;
      x.func = r.func;
      x.err_type = err_type;
      x.hdr = r.header();
      if (e.flr_either && err_type != CM_ERR_UR) x.alt_type = CM_ERR_UR;
      if (e.flr_either) e.flr_error = x;
      errors.push_back(x);
      e.status = (err_type == CM_ERR_CA) ? CM_CPL_CA : CM_CPL_UR;
      e.with_data = 0;
      return e;
    end
    if (e.flr_either) begin
      cm_err_exp x = new();
      x.req = r;
      x.func = r.func;
      x.err_type = CM_ERR_UR;
      x.hdr = r.header();
      x.optional = 1;
      e.flr_error = x;
      errors.push_back(x);
    end

    // Accepted requests
    e.status = CM_CPL_SC;
    if (r.kind == REQ_MWR) begin
      reg_write(r.func, off, r.data[0], r.fbe);
      if (r.len == 2) reg_write(r.func, off + 4, r.data[1], r.lbe);
      return e;
    end
    e.with_data = 1;
    if (region == 1) begin
      e.window = 1;
      e.held_func = held_func[r.func];
      e.held_all = held_all;
      e.limit_low = hrt_cfg[r.func] < hrt_cfg_prev[r.func] ? hrt_cfg[r.func] : hrt_cfg_prev[r.func];
      e.limit_high = hrt_cfg[r.func] > hrt_cfg_prev[r.func] ? hrt_cfg[r.func] : hrt_cfg_prev[r.func];
      window_log.push_back(e);
      window_reads[r.func]++;
      if (r.len >= 2) begin
        held_func[r.func]++;
        held_all++;
      end
      return e;
    end
    if (r.func == 0 && off == CM_POOL_ZERO) begin
      e.zero_mark = zero_gos;
      zero_polls.push_back(e);
    end
    for (int w = 0; w < 2; w++) begin
      e.reg_mask[w] = 0;
      e.reg_max[w]  = -1;
      if (w < r.len && host_mem != null && host_mem.host_register(r.func, off + 16'(4 * w)))
        host_mem.read_arrival(e, w, off + 16'(4 * w));
      else if (w < r.len && (region == 0 || region >= 4))
        reg_expect(r.func, off + 16'(4 * w), e.reg_mask[w], e.reg_value[w], e.reg_max[w]);
    end
    return e;
  endfunction

  // SEED REQUESTS
  // A request is judged as the specification's rules give it, in their order,
  // in the cycle after it was taken and before the answer beats of that cycle.
  // Next to an FLR edge either side's answer is right.
  function void seed_accept(cm_seed_req r);
    int f = r.func;
    bit gone = f >= CM_NFUNC || !exists(f) || in_flr[f];
    cm_seed_req holder;
    r.flr_mark = f < CM_NFUNC ? flr_starts[f] : 0;
    if (gone) begin
      r.reset_allowed = 1;
      if (f >= CM_NFUNC || !exists(f) || !flr_either[f]) return;
    end

    // A refusal waiting for the port keeps the port from taking a request,
    // so an open request whose answer has not begun is held. Once the held
    // request's answer is on the port, the function may or may not still
    // hold it.
    holder = seed_holder[f];
    if (holder != null && !holder.done) begin
      if (holder.offered < 0) begin
        holder.held = 1;
        r.empty_allowed = 1;
        return;
      end
      r.maybe_held = 1;
      r.empty_allowed = 1;
    end
    if (seed_health != SEED_HEALTH_UP) begin
      r.unhealthy_allowed = 1;
      if (seed_health == SEED_HEALTH_DOWN) return;
    end
    r.held = !r.maybe_held;
    r.ok_allowed = 1;
    r.empty_allowed = 1;
    seed_holder[f] = r;
  endfunction

  // Returns what is wrong with the answer, or nothing
  function string seed_answer(cm_seed_req r, longint latency);
    int f = r.func;
    if (f < CM_NFUNC && seed_holder[f] == r) seed_holder[f] = null;
    case (r.status)
      CM_SEED_OK: if (!r.ok_allowed) return "answered OK";
      CM_SEED_EMPTY: begin
        if (!r.empty_allowed) return "answered EMPTY";
        if (r.held && latency < CM_SEED_DEADLINE && !seed_ded[f])
          return $sformatf("EMPTY after %0d cycles, before the deadline", latency);
      end
      CM_SEED_UNHEALTHY: if (!r.unhealthy_allowed) return "answered UNHEALTHY";
      default: begin
        if (!r.reset_allowed && !(r.held && flr_starts[f] != r.flr_mark)) return "answered RESET";
      end
    endcase
    if (r.status == CM_SEED_OK && !in_flr[f]) begin
      seeds_ok[f]++;
      seed_takes[f]++;
    end
    return "";
  endfunction

  // A window completion left on TX. Counters of a function in FLR stay at reset.
  function void window_done(cm_expect e, bit busy, bit expired, int words);
    int f = e.req.func;
    if (!in_flr[f] && flr_starts[f] == e.flr_mark) begin
      window_cpls[f]++;
      if (busy) busy_cpls[f]++;
      words_seen[f] += words;
    end
    if (busy && !in_flr[0]) busy_total++;
    if (expired && !in_flr[0]) expired_cpls++;
    if (e.req.len >= 2) begin
      held_func[f]--;
      held_all--;
    end
  endfunction
endclass
