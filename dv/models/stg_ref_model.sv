// testbench arithmetic mixes int, longint and 128-bit times on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package stg_ref_pkg;

  import stg_pkg::*;
  import stg_regmap_pkg::*;
  import stg_dv_pkg::*;

  typedef struct {
    int          stream;
    logic [31:0] seq;
  } gap_t;

  // a copy that a background frame built before a time step can carry
  typedef struct {
    stg_desc desc;
    int      version;
    stg_tmpl tmpl;
    string   key;
  } be_copy_t;

  // a copy that a background frame can be built from, and the request time it stands for
  typedef struct {
    be_copy_t copy;
    fixed_t   chosen;
    bit       before_step;
  } be_choice_t;

  // frames built at most while the builds a background flush took from a stream are searched for
  localparam int FLUSH_BUILDS = 2_000;

  // builds of a stream that background flushes took before one of its frames, as searched
  class stg_lost_path;
    stg_stream_state state;
    stg_stream_state rewound;
    int              choice;
    int              bytes;
    bit              renumbered;
    int              ports[$];
  endclass

  class stg_ref_model;
    int              ports;
    int              streams;
    int              templates;
    int              entries;

    // background frames of a stream made before a time step leave from its port's pool, lane and
    // staging ahead of its later frames, so no more than this many bytes of the stream can follow
    // the event word before them
    longint          be_before_step_bytes;

    // background frames that can wait built on one port: a staging buffer full of runts, and two
    // jobs of every slot
    int              staged_frames_max;

    // bytes of a stream that background flushes can take before one of its frames: a staging
    // buffer and the pool, each job of the longest length
    int              lost_bytes_max;

    // administrative copies, as written
    stg_desc         desc_admin[int];
    stg_tmpl         tmpl_admin[int];
    stg_cal          cal_admin[MAX_PORTS];

    // committed history
    desc_version_t   desc_hist[int][$];
    tmpl_version_t   tmpl_hist[int][$];
    stg_cal          cal_oper[MAX_PORTS];
    stg_cal_engine   engine[MAX_PORTS];
    int              commit_count;

    fixed_t          be_floor[int];
    be_copy_t        be_before_step[int][$];
    longint          be_bytes_since_step[int];
    stg_frame        prebuilt[string];
    stg_stream_state before_rewind[int];
    bit              mark_stream[int];
    bit              mark_tmpl[int];

    // flushed frames that became gaps, for the scoreboard to take
    gap_t            gaps[$];

    // background frames of an older copy built before a newer copy's first frame, and still to be
    // seen: the state they run on from, the first number after them and the copies they can carry
    stg_stream_state held_state[int];
    logic [31:0]     held_end[int];
    be_copy_t        held_copies[int][$];
    int              held_count;

    // what an attempt to explain a frame can change, kept so that a failed attempt is taken back
    stg_stream_state kept_state;
    stg_frame        kept_prebuilt[string];
    bit              kept_held;
    stg_stream_state kept_held_state;
    logic [31:0]     kept_held_end;
    be_copy_t        kept_held_copies[$];
    int              kept_held_count;

    stg_stream_state state[int];
    longint          flushed_count[int];
    int              dropped[MAX_PORTS];
    int              built[MAX_PORTS];
    int              errors;

    function new(stg_cfg_t cfg);
      ports = cfg.ports;
      streams = cfg.streams;
      templates = cfg.templates;
      entries = cfg.entries;
      be_before_step_bytes = longint'(cfg.stage_bytes) + longint'(BE_POOL_JOBS + 2) * longint'(LEN_OVERSIZE);
      staged_frames_max = int'(cfg.stage_bytes) / (LEN_RUNT - 4) + 2 * int'(cfg.be_slots);
      lost_bytes_max = int'(cfg.stage_bytes) + BE_POOL_JOBS * LEN_OVERSIZE;
      for (int p = 0; p < MAX_PORTS; p++) begin
        cal_admin[p] = new();
        engine[p] = new();
      end
      core_reset();
    endfunction

    // a core reset loses every operational copy and all dynamic state
    function void core_reset();
      desc_hist.delete();
      tmpl_hist.delete();
      state.delete();
      flushed_count.delete();
      mark_stream.delete();
      mark_tmpl.delete();
      desc_admin.delete();
      tmpl_admin.delete();
      be_floor.delete();
      be_before_step.delete();
      prebuilt.delete();
      before_rewind.delete();
      held_state.delete();
      held_end.delete();
      held_copies.delete();
      held_count = 0;
      gaps.delete();
      be_bytes_since_step.delete();
      for (int p = 0; p < MAX_PORTS; p++) begin
        engine[p].reset();
        cal_oper[p] = null;
        cal_admin[p] = new();
        dropped[p] = 0;
        built[p] = 0;
      end
    endfunction

    function void error(string text);
      errors++;
      $error("model: %s", text);
    endfunction

    function stg_desc desc_w(int stream);
      if (!desc_admin.exists(stream)) desc_admin[stream] = new();
      return desc_admin[stream];
    endfunction

    function stg_tmpl tmpl_w(int tmpl);
      if (!tmpl_admin.exists(tmpl)) tmpl_admin[tmpl] = new();
      return tmpl_admin[tmpl];
    endfunction

    // register write accepted by the block
    function void write(logic [21:0] addr, logic [31:0] data);
      int unsigned a;
      int unsigned off;
      int index;
      a = addr;
      if (a >= WIN_DESC_BASE && a < WIN_DESC_BASE + WIN_DESC_SIZE) begin
        stg_desc d;
        off = a - WIN_DESC_BASE;
        d = desc_w(off / DESC_STRIDE);
        d.word[(off % DESC_STRIDE) / 4] = data;
      end else if (a >= WIN_TMPL_BASE && a < WIN_TMPL_BASE + WIN_TMPL_SIZE) begin
        stg_tmpl t;
        off = a - WIN_TMPL_BASE;
        t = tmpl_w(off / TMPL_STRIDE);
        t.bytes_word[(off % TMPL_STRIDE) / 4] = data;
      end else if (a >= WIN_LAYOUT_BASE && a < WIN_LAYOUT_BASE + WIN_LAYOUT_SIZE) begin
        stg_tmpl t;
        off = a - WIN_LAYOUT_BASE;
        t = tmpl_w(off / LAYOUT_STRIDE);
        t.layout[(off % LAYOUT_STRIDE) / 4] = data;
      end else if (a >= WIN_MODDEF_BASE && a < WIN_MODDEF_BASE + WIN_MODDEF_SIZE) begin
        stg_tmpl t;
        off = a - WIN_MODDEF_BASE;
        t = tmpl_w(off / MODDEF_STRIDE);
        t.moddef[(off % MODDEF_STRIDE) / 4] = data;
      end else if (a >= WIN_LIST_BASE && a < WIN_LIST_BASE + WIN_LIST_SIZE) begin
        stg_tmpl t;
        off = a - WIN_LIST_BASE;
        t = tmpl_w(off / LIST_STRIDE);
        t.list[(off % LIST_STRIDE) / 4] = data;
      end else if (a >= WIN_CAL_BANK_BASE && a < WIN_CAL_BANK_BASE + WIN_CAL_BANK_SIZE) begin
        off = a - WIN_CAL_BANK_BASE;
        index = (off % CAL_BANK_STRIDE) / CAL_ENTRY_STRIDE;
        if (off % CAL_ENTRY_STRIDE == E_OFFSET_NS) cal_admin[off / CAL_BANK_STRIDE].offset[index] = data;
        else cal_admin[off / CAL_BANK_STRIDE].stream[index] = int'(data[STREAM_W-1:0]);
      end else if (a >= WIN_CAL_CTRL_BASE && a < WIN_CAL_CTRL_BASE + WIN_CAL_CTRL_SIZE) begin
        stg_cal c;
        off = a - WIN_CAL_CTRL_BASE;
        c = cal_admin[off / CAL_CTRL_STRIDE];
        case (off % CAL_CTRL_STRIDE)
          C_ADMIN_BASE_SEC_HI: c.base = set_sec_hi(c.base, data);
          C_ADMIN_BASE_SEC_LO: c.base = set_sec_lo(c.base, data);
          C_ADMIN_BASE_NS: c.base = set_ns(c.base, data);
          C_ADMIN_CYCLE_NS: c.cycle_ns = longint'(data);
          C_ADMIN_COUNT: c.count = int'(data);
          default: ;
        endcase
      end else if (a == WIN_STRM_CTRL_BASE + M_MARK_STREAM) begin
        mark_stream[int'(data[STREAM_W-1:0])] = 1;
      end else if (a == WIN_STRM_CTRL_BASE + M_MARK_TEMPLATE) begin
        mark_tmpl[int'(data[TMPL_W-1:0])] = 1;
      end else if (a == WIN_STRM_CTRL_BASE + M_MARK_CLEAR) begin
        mark_stream.delete();
        mark_tmpl.delete();
      end
    endfunction

    static function fixed_t set_sec_hi(fixed_t t, logic [31:0] data);
      stg_time_t v;
      v = from_fixed(t);
      v.sec[47:32] = data[15:0];
      return to_fixed(v);
    endfunction
    static function fixed_t set_sec_lo(fixed_t t, logic [31:0] data);
      stg_time_t v;
      v = from_fixed(t);
      v.sec[31:0] = data;
      return to_fixed(v);
    endfunction
    static function fixed_t set_ns(fixed_t t, logic [31:0] data);
      stg_time_t v;
      v = from_fixed(t);
      v.ns = data;
      return to_fixed(v);
    endfunction

    // calendar commit accepted; returns the swap instant
    function fixed_t cal_commit(int port, fixed_t change);
      cal_version_t v;
      stg_cal retired;
      v.cal = cal_admin[port].copy();
      v.swap = swap_instant(v.cal.base, v.cal.cycle_ns, change);
      engine[port].commit(v);
      retired = cal_oper[port];
      cal_oper[port] = v.cal;

      // the retired bank becomes the administrative one with its old entries
      if (retired == null) cal_admin[port] = new();
      else cal_admin[port] = retired.copy();
      cal_admin[port].base = v.cal.base;
      cal_admin[port].cycle_ns = v.cal.cycle_ns;
      cal_admin[port].count = v.cal.count;
      return v.swap;
    endfunction

    // restart a port's emission after a time step
    function void restart_engine(int port, fixed_t at, fixed_t done_before);
      engine[port].restart(at, done_before);
    endfunction

    // after a time step the version bits of done commits hold in either time line, so their copies
    // apply to every frame built later whatever its scheduled time. Background frames are not flushed,
    // so the copies in force between a stream's floor and the event stay on offer until a frame built
    // after the step is seen. The floors were times of the old line. No request enters the request
    // stage before the last event word, so its time in the new line is every stream's floor.
    function void settle(fixed_t done_before, fixed_t resumed);
      foreach (desc_hist[stream]) keep_be_copies(stream, done_before);
      be_bytes_since_step.delete();
      be_floor.delete();
      foreach (desc_hist[stream]) be_floor[stream] = resumed;
      prebuilt.delete();
      foreach (desc_hist[stream]) begin
        for (int i = 0; i < desc_hist[stream].size(); i++) if (desc_hist[stream][i].change < done_before) desc_hist[stream][i].change = '0;
      end
      foreach (tmpl_hist[t]) begin
        for (int i = 0; i < tmpl_hist[t].size(); i++) if (tmpl_hist[t][i].change < done_before) tmpl_hist[t][i].change = '0;
      end
    endfunction

    // number a is above number b when a - b, modulo 2^32, lies in 1 to 2^31 - 1
    static function bit seq_above(logic [31:0] a, logic [31:0] b);
      logic [31:0] d;
      d = a - b;
      return d != 0 && !d[31];
    endfunction

    // Frames flushed by a step keep their build state advanced. A flushed frame at or below the
    // launch mark of its stream (the highest number it sent before the event word) is a gap and is
    // never sent. Each stream's sequence row returns to the value its oldest other flushed frame
    // started from, and a stream with only gaps keeps it. A flushed frame that restarted the
    // injection counters of its copy passes the restart on to the next frame of that copy.
    function void flush(int port, int count, stg_frame held, const ref logic [31:0] launch_mark[int]);
      stg_frame oldest[int];
      int restarted[int];
      stg_frame f;
      for (int i = 0; i < count; i++) begin
        if (i == 0 && held != null) f = held;
        else f = next_tt(port);
        if (f == null) begin
          error($sformatf("port %0d: %0d frames flushed, only %0d were emitted", port, count, i));
          break;
        end
        if (!flushed_count.exists(f.stream)) flushed_count[f.stream] = 0;
        flushed_count[f.stream]++;
        if (!f.start_state.valid || f.version > f.start_state.version ||
            (f.start_state.inj_restart != 0 && f.version == f.start_state.inj_restart)) begin
          restarted[f.stream] = f.version;
        end
        if (launch_mark.exists(f.stream) && !seq_above(f.seq, launch_mark[f.stream])) begin
          gaps.push_back('{stream: f.stream, seq: f.seq});
          continue;
        end
        if (!oldest.exists(f.stream)) oldest[f.stream] = f;
      end
      foreach (oldest[stream]) begin
        stg_stream_state st;
        st = stream_state(stream);
        before_rewind[stream] = st.copy();
        st.seq = oldest[stream].seq_before;
        st.inj_phase = oldest[stream].inj_phase_before;
        st.inj_done = oldest[stream].inj_done_before;
      end

      // the flushed frames are all built by now, so the restart waits for the next one
      foreach (restarted[stream]) begin
        stg_stream_state st;
        st = stream_state(stream);
        st.inj_restart = restarted[stream];
      end
    endfunction

    function bit tt_passes(stg_desc d, int port, fixed_t sched);
      return d.enabled() && !d.be() && d.port() == port && sched >= d.start() && (!d.has_stop() || sched < d.stop());
    endfunction

    // time-triggered frames of a port still to come below a time, counted without building them
    function int tt_frames_before(int port, stg_frame held, fixed_t limit);
      stg_cal_engine probe;
      stg_desc d;
      int version;
      int stream;
      fixed_t sched;
      probe = engine[port].copy();
      tt_frames_before = (held != null && held.sched < limit) ? 1 : 0;
      while (probe.next(stream, sched) && sched < limit) begin
        if (desc_at(stream, sched, d, version) && tt_passes(d, port, sched)) tt_frames_before++;
      end
    endfunction

    // first frame of a port after a restart at a point, on a copy of the engine; anchor is the cycle
    // start the restart chose, zero when the calendar in force there is idle
    function bit restart_probe(int port, fixed_t at, fixed_t done_before, fixed_t horizon, output int stream,
                               output fixed_t sched, output fixed_t anchor);
      stg_cal_engine probe;
      stg_desc d;
      int version;
      probe = engine[port].copy();
      probe.restart(at, done_before);
      anchor = (probe.current != null && probe.current.count != 0) ? probe.cycle_start : '0;
      while (probe.next(stream, sched) && sched < horizon) begin
        if (desc_at(stream, sched, d, version) && tt_passes(d, port, sched)) return 1;
      end
      return 0;
    endfunction

    // stream commit accepted
    function void strm_commit(fixed_t change);
      commit_count++;
      foreach (mark_stream[s]) begin
        desc_version_t v;
        stg_desc retired;
        v.change = change;
        v.desc = desc_w(s).copy();
        v.version = commit_count;
        retired = desc_hist.exists(s) && desc_hist[s].size() != 0 ? desc_hist[s][$].desc : null;
        desc_hist[s].push_back(v);
        if (retired == null) desc_admin[s] = new();
        else desc_admin[s] = retired.copy();
      end
      foreach (mark_tmpl[t]) begin
        tmpl_version_t v;
        stg_tmpl retired;
        v.change = change;
        v.tmpl = tmpl_w(t).copy();
        retired = tmpl_hist.exists(t) && tmpl_hist[t].size() != 0 ? tmpl_hist[t][$].tmpl : null;
        tmpl_hist[t].push_back(v);
        if (retired == null) tmpl_admin[t] = new();
        else tmpl_admin[t] = retired.copy();
      end
      mark_stream.delete();
      mark_tmpl.delete();
    endfunction

    function bit desc_at(int stream, fixed_t when, output stg_desc desc, output int version);
      desc = null;
      version = 0;
      if (!desc_hist.exists(stream)) return 0;
      for (int i = 0; i < desc_hist[stream].size(); i++) begin
        if (desc_hist[stream][i].change <= when) begin
          desc = desc_hist[stream][i].desc;
          version = desc_hist[stream][i].version;
        end
      end
      return desc != null;
    endfunction

    function stg_tmpl tmpl_at(int tmpl, fixed_t when);
      tmpl_at = null;
      if (!tmpl_hist.exists(tmpl)) return null;
      for (int i = 0; i < tmpl_hist[tmpl].size(); i++) if (tmpl_hist[tmpl][i].change <= when) tmpl_at = tmpl_hist[tmpl][i].tmpl;
    endfunction

    function int tmpl_index(int tmpl, fixed_t when);
      tmpl_index = -1;
      if (!tmpl_hist.exists(tmpl)) return -1;
      for (int i = 0; i < tmpl_hist[tmpl].size(); i++) if (tmpl_hist[tmpl][i].change <= when) tmpl_index = i;
    endfunction

    // a stream whose template has had its signature at this offset in any committed version
    function bit sig_offset_possible(int stream, int offset, bit be);
      if (!desc_hist.exists(stream)) return 0;
      for (int i = 0; i < desc_hist[stream].size(); i++) begin
        stg_desc d;
        d = desc_hist[stream][i].desc;
        if (d.be() != be || !tmpl_hist.exists(d.tmpl())) continue;
        for (int j = 0; j < tmpl_hist[d.tmpl()].size(); j++) begin
          if (tmpl_hist[d.tmpl()][j].tmpl.flag(L_FLAG_SIG) && tmpl_hist[d.tmpl()][j].tmpl.sig_off() == offset) return 1;
        end
      end
      return 0;
    endfunction

    // signature offset of a stream's current template, or -1
    function int sig_offset(int stream, fixed_t when);
      stg_desc d;
      stg_tmpl t;
      int version;
      if (!desc_at(stream, when, d, version)) return -1;
      t = tmpl_at(d.tmpl(), when);
      if (t == null || !t.flag(L_FLAG_SIG)) return -1;
      return t.sig_off();
    endfunction

    // every signature offset in use by templates committed so far
    function void sig_offsets(ref int offsets[$]);
      bit seen[256];
      offsets.delete();
      foreach (seen[o]) seen[o] = 0;
      foreach (tmpl_hist[t]) begin
        for (int i = 0; i < tmpl_hist[t].size(); i++) begin
          if (tmpl_hist[t][i].tmpl.flag(L_FLAG_SIG)) seen[tmpl_hist[t][i].tmpl.sig_off()] = 1;
        end
      end
      foreach (seen[o]) if (seen[o]) offsets.push_back(o);
    endfunction

    function stg_stream_state stream_state(int stream);
      if (!state.exists(stream)) begin
        state[stream] = new();
        state[stream].valid = 0;
        state[stream].seq = 0;
        state[stream].inj_phase = 0;
        state[stream].inj_done = 0;
      end
      return state[stream];
    endfunction

    // next time-triggered frame of a port, skipping dropped requests; null when idle
    function stg_frame next_tt(int port);
      int stream;
      fixed_t sched;
      fixed_t first;
      stg_desc d;
      int version;
      first = '0;
      forever begin
        if (!engine[port].next(stream, sched)) return null;
        if (first == 0) first = sched;
        if (!desc_at(stream, sched, d, version)) begin
          error($sformatf("calendar of port %0d names stream %0d at %s, which has no committed descriptor (%0d versions)",
                          port, stream, time_str(sched), desc_hist.exists(stream) ? desc_hist[stream].size() : -1));
          return null;
        end
        if (!d.enabled() || d.be() || d.port() != port || sched < d.start() ||
            (d.has_stop() && sched >= d.stop())) begin
          dropped[port]++;
          continue;
        end
        built[port]++;
        if (prebuilt.size() != 0 && prebuilt.exists(prebuilt_key(port, stream, sched))) begin
          next_tt = prebuilt[prebuilt_key(port, stream, sched)];
          prebuilt.delete(prebuilt_key(port, stream, sched));
        end else begin
          next_tt = build(port, stream, d, version, sched, 0);
        end
        next_tt.entry_sched = first;
        return next_tt;
      end
    endfunction

    // streams of the next frames of a port, counted on a copy of the engine without building them
    function void tt_streams_ahead(int port, stg_frame held, int count, ref int frames[int]);
      stg_cal_engine probe;
      stg_desc d;
      int version;
      int stream;
      int found;
      fixed_t sched;
      frames.delete();
      found = 0;
      if (held != null && count > 0) begin
        frames[held.stream] = 1;
        found = 1;
      end
      probe = engine[port].copy();
      while (found < count && probe.next(stream, sched)) begin
        if (!desc_at(stream, sched, d, version) || !tt_passes(d, port, sched)) continue;
        frames[stream] = frames.exists(stream) ? frames[stream] + 1 : 1;
        found++;
      end
    endfunction

    // Frames of one stream on two ports, or in two classes, can leave in another order than they
    // were built. The sequence number a frame carries shows how many were built before it, so the
    // frames the hardware built first are built here ahead of their port's turn and kept until it
    // comes.
    static function string prebuilt_key(int port, int stream, fixed_t sched);
      return $sformatf("%0d/%0d/%0h", port, stream, sched);
    endfunction

    function int build_ahead(int port, int stream, int count, int search);
      stg_cal_engine probe;
      stg_desc d;
      int version;
      int named;
      fixed_t sched;
      build_ahead = 0;
      probe = engine[port].copy();
      for (int i = 0; i < search && build_ahead < count; i++) begin
        if (!probe.next(named, sched)) break;
        if (named != stream || !desc_at(named, sched, d, version) || !tt_passes(d, port, sched)) continue;
        if (prebuilt.exists(prebuilt_key(port, named, sched))) continue;
        prebuilt[prebuilt_key(port, named, sched)] = build(port, named, d, version, sched, 0);
        build_ahead++;
      end
    endfunction

    // A frame of a newer copy that carries a later number than expected can follow background frames
    // of an older copy that were built first and still wait in staging. Their numbers are set aside,
    // and those frames are matched later from the state the older copy left. Returns the count set
    // aside, zero when no older background copy can have been built.
    function int hold_background(int stream, int version, int count);
      stg_stream_state st;
      fixed_t change;
      fixed_t times[$];
      be_copy_t candidates[$];
      be_copy_t copies[$];
      bit seen[string];
      st = stream_state(stream);
      if (held_state.exists(stream) || (st.valid && st.version >= version) || !desc_hist.exists(stream)) return 0;
      change = '0;
      for (int i = 0; i < desc_hist[stream].size(); i++) if (desc_hist[stream][i].version == version) change = desc_hist[stream][i].change;

      // copies in force from the floor to the newer copy, then those kept across a step
      if (change != 0) begin
        be_times(stream, be_floor.exists(stream) ? be_floor[stream] : '0, change - 1, times);
        times.sort();
        foreach (times[i]) begin
          be_copy_t c;
          if (!desc_at(stream, times[i], c.desc, c.version)) continue;
          c.tmpl = tmpl_at(c.desc.tmpl(), times[i]);
          c.key = copy_key(c.version, c.desc.tmpl(), tmpl_index(c.desc.tmpl(), times[i]));
          candidates.push_back(c);
        end
      end
      if (be_before_step.exists(stream)) begin
        for (int i = 0; i < be_before_step[stream].size(); i++) candidates.push_back(be_before_step[stream][i]);
      end
      foreach (candidates[i]) begin
        be_copy_t c;
        c = candidates[i];
        if (c.tmpl == null || !c.desc.enabled() || !c.desc.be() || c.version >= version) continue;
        if ((st.valid && c.version < st.version) || seen.exists(c.key)) continue;
        seen[c.key] = 1;
        copies.push_back(c);
      end
      if (copies.size() == 0) return 0;

      held_state[stream] = st.copy();
      held_end[stream] = st.seq + 32'(count);
      held_copies[stream] = copies;
      held_count++;
      st.seq += 32'(count);
      return count;
    endfunction

    function void checkpoint(int stream);
      kept_state = state.exists(stream) ? state[stream].copy() : null;
      kept_prebuilt = prebuilt;
      kept_held = held_state.exists(stream);
      if (kept_held) begin
        kept_held_state = held_state[stream].copy();
        kept_held_end = held_end[stream];
        kept_held_copies = held_copies[stream];
      end
      kept_held_count = held_count;
    endfunction

    function void rollback(int stream);
      if (kept_state == null) state.delete(stream);
      else state[stream] = kept_state.copy();
      prebuilt = kept_prebuilt;
      held_state.delete(stream);
      held_end.delete(stream);
      held_copies.delete(stream);
      if (kept_held) begin
        held_state[stream] = kept_held_state.copy();
        held_end[stream] = kept_held_end;
        held_copies[stream] = kept_held_copies;
      end
      held_count = kept_held_count;
    endfunction

    // take back a time-triggered frame just built, and build it again later from the state then
    function void unbuild(stg_frame f);
      state[f.stream] = f.start_state.copy();
    endfunction

    function stg_frame build_again(stg_frame f);
      stg_desc d;
      int version;
      void'(desc_at(f.stream, f.sched, d, version));
      return build(f.port, f.stream, d, version, f.sched, f.be);
    endfunction

    // background frames: the copies are chosen at the request stage, which the receiver only
    // bounds, so every copy in force between the two bounds is an option

    // times that pick every copy in force from earliest to latest, latest first
    function void be_times(int stream, fixed_t earliest, fixed_t latest, ref fixed_t times[$]);
      times.delete();
      times.push_back(latest);
      if (desc_hist.exists(stream)) begin
        for (int i = 0; i < desc_hist[stream].size(); i++) begin
          fixed_t c;
          c = desc_hist[stream][i].change;
          if (c > earliest && c <= latest) times.push_back(c - 1);
        end
      end
      foreach (tmpl_hist[t]) begin
        for (int i = 0; i < tmpl_hist[t].size(); i++) begin
          fixed_t c;
          c = tmpl_hist[t][i].change;
          if (c > earliest && c <= latest) times.push_back(c - 1);
        end
      end
      if (earliest != 0 && earliest <= latest) times.push_back(earliest);
    endfunction

    function string copy_key(int version, int tmpl, int tmpl_version);
      return $sformatf("%0d/%0d/%0d", version, tmpl, tmpl_version);
    endfunction

    // background copies of a stream from its floor up to a time step's event, kept in request order
    function void keep_be_copies(int stream, fixed_t limit);
      fixed_t times[$];
      be_copy_t kept[$];
      bit seen[string];
      if (be_before_step.exists(stream)) begin
        for (int i = 0; i < be_before_step[stream].size(); i++) begin
          kept.push_back(be_before_step[stream][i]);
          seen[be_before_step[stream][i].key] = 1;
        end
      end
      be_times(stream, be_floor.exists(stream) ? be_floor[stream] : '0, limit - 1, times);
      times.sort();
      foreach (times[i]) begin
        be_copy_t c;
        if (!desc_at(stream, times[i], c.desc, c.version) || !c.desc.enabled() || !c.desc.be()) continue;
        c.tmpl = tmpl_at(c.desc.tmpl(), times[i]);
        c.key = copy_key(c.version, c.desc.tmpl(), tmpl_index(c.desc.tmpl(), times[i]));
        if (c.tmpl == null || seen.exists(c.key)) continue;
        seen[c.key] = 1;
        kept.push_back(c);
      end
      if (kept.size() != 0) be_before_step[stream] = kept;
    endfunction

    function void be_options(int stream, fixed_t latest, ref stg_frame options[$]);
      fixed_t times[$];
      stg_stream_state saved;
      string built_keys[string];
      options.delete();
      be_times(stream, be_floor.exists(stream) ? be_floor[stream] : '0, latest, times);
      saved = stream_state(stream).copy();
      foreach (times[i]) begin
        stg_desc d;
        int version;
        string key;
        if (!desc_at(stream, times[i], d, version)) continue;
        key = copy_key(version, d.tmpl(), tmpl_index(d.tmpl(), times[i]));
        if (built_keys.exists(key)) continue;
        built_keys[key] = "";
        be_numberings(stream, d, version, tmpl_at(d.tmpl(), times[i]), times[i], key, 0, saved, options);
      end

      // copies of frames built before the latest time step
      if (be_before_step.exists(stream)) begin
        for (int i = 0; i < be_before_step[stream].size(); i++) begin
          be_copy_t c;
          c = be_before_step[stream][i];
          if (be_bytes_since_step.exists(stream) && be_bytes_since_step[stream] > be_before_step_bytes) break;
          if (built_keys.exists(c.key)) continue;
          built_keys[c.key] = "";
          be_numberings(stream, c.desc, c.version, c.tmpl, '0, c.key, 1, saved, options);
        end
      end

      // frames of an older copy built ahead of a newer one
      if (held_state.exists(stream)) begin
        for (int i = 0; i < held_copies[stream].size(); i++) begin
          stg_frame f;
          be_copy_t c;
          c = held_copies[stream][i];
          state[stream] = held_state[stream].copy();
          f = build(c.desc.port(), stream, c.desc, c.version, '0, 1, c.tmpl);
          f.chosen = '0;
          f.copy_key = c.key;
          f.after = state[stream];
          f.old_copy = 1;
          options.push_back(f);
        end
      end
      state[stream] = saved;
    endfunction

    // one option per numbering the frame can carry around a rewind
    function void be_numberings(int stream, stg_desc d, int version, stg_tmpl t, fixed_t chosen, string key,
                                bit before_step, stg_stream_state saved, ref stg_frame options[$]);
      for (int numbering = 0; numbering < (before_rewind.exists(stream) ? 2 : 1); numbering++) begin
        stg_frame f;
        state[stream] = saved.copy();
        if (numbering == 1) begin
          state[stream].seq = before_rewind[stream].seq;
          state[stream].inj_phase = before_rewind[stream].inj_phase;
          state[stream].inj_done = before_rewind[stream].inj_done;
        end
        f = build(d.port(), stream, d, version, chosen, 1, t);
        f.chosen = chosen;
        f.copy_key = key;
        f.before_step = before_step;
        f.after = state[stream];
        f.numbered_before_rewind = (numbering == 1);
        options.push_back(f);
      end
    endfunction

    // copies in the order their frames can be built: those kept across the latest step, then those
    // in force from the floor to the latest time, each standing for the latest time it is in force
    function void be_choices(int stream, fixed_t latest, ref be_choice_t choices[$]);
      fixed_t times[$];
      bit seen[string];
      be_choice_t later[$];
      choices.delete();
      be_times(stream, be_floor.exists(stream) ? be_floor[stream] : '0, latest, times);
      times.sort();
      for (int i = times.size() - 1; i >= 0; i--) begin
        be_choice_t c;
        if (!desc_at(stream, times[i], c.copy.desc, c.copy.version)) continue;
        c.copy.tmpl = tmpl_at(c.copy.desc.tmpl(), times[i]);
        c.copy.key = copy_key(c.copy.version, c.copy.desc.tmpl(), tmpl_index(c.copy.desc.tmpl(), times[i]));
        if (seen.exists(c.copy.key)) continue;
        seen[c.copy.key] = 1;
        c.chosen = times[i];
        c.before_step = 0;
        later.push_front(c);
      end
      if (be_before_step.exists(stream)) begin
        for (int i = 0; i < be_before_step[stream].size(); i++) begin
          be_choice_t c;
          if (be_bytes_since_step.exists(stream) && be_bytes_since_step[stream] > be_before_step_bytes) break;
          if (seen.exists(be_before_step[stream][i].key)) continue;
          c.copy = be_before_step[stream][i];
          c.chosen = '0;
          c.before_step = 1;
          choices.push_back(c);
        end
      end
      foreach (later[i]) choices.push_back(later[i]);
    endfunction

    // A background frame that follows builds of its stream taken by background flushes. Each taken
    // build advanced the length, modifier, random and PRBS state as a sent frame does, and came from
    // the copy of the build before it or a later one. The rewind gave back the numbers and injection
    // counters, so the frame starts from those of the oldest taken build. Fewer taken builds are
    // tried first, up to the frames that a staging buffer and the pool hold. Returns the frame that
    // matches the bytes received, or null.
    function stg_frame be_after_flush(int stream, fixed_t latest, const ref byte unsigned plain[$], input int size);
      be_choice_t choices[$];
      stg_lost_path frontier[$];
      stg_stream_state saved;
      int budget;
      be_choices(stream, latest, choices);
      saved = stream_state(stream).copy();
      budget = FLUSH_BUILDS;
      for (int numbering = 0; numbering < (before_rewind.exists(stream) ? 2 : 1); numbering++) begin
        stg_lost_path start;
        start = new();
        start.state = saved.copy();
        if (numbering == 1) begin
          start.state.seq = before_rewind[stream].seq;
          start.state.inj_phase = before_rewind[stream].inj_phase;
          start.state.inj_done = before_rewind[stream].inj_done;
        end
        start.rewound = start.state.copy();
        start.choice = 0;
        start.bytes = 0;
        start.renumbered = (numbering == 1);
        frontier.push_back(start);
      end

      for (int taken = 1; taken <= staged_frames_max && frontier.size() != 0 && budget > 0; taken++) begin
        stg_lost_path next[$];

        // one more build taken on every path
        foreach (frontier[n]) begin
          for (int i = choices.size() - 1; i >= frontier[n].choice && budget > 0; i--) begin
            stg_lost_path path;
            stg_frame lost;
            be_copy_t c;
            c = choices[i].copy;
            state[stream] = frontier[n].state.copy();
            lost = build(c.desc.port(), stream, c.desc, c.version, choices[i].chosen, 1, c.tmpl);
            budget--;
            if (frontier[n].bytes + lost.len > lost_bytes_max) continue;
            path = new();
            path.state = state[stream].copy();
            path.rewound = frontier[n].rewound;
            path.choice = i;
            path.bytes = frontier[n].bytes + lost.len;
            path.renumbered = frontier[n].renumbered;
            path.ports = frontier[n].ports;
            path.ports.push_back(lost.port);
            next.push_back(path);
          end
        end

        // the received frame after each path
        foreach (next[n]) begin
          for (int i = choices.size() - 1; i >= next[n].choice && budget > 0; i--) begin
            stg_frame f;
            be_copy_t c;
            c = choices[i].copy;
            state[stream] = next[n].state.copy();
            state[stream].seq = next[n].rewound.seq;
            state[stream].inj_phase = next[n].rewound.inj_phase;
            state[stream].inj_done = next[n].rewound.inj_done;
            f = build(c.desc.port(), stream, c.desc, c.version, choices[i].chosen, 1, c.tmpl);
            budget--;
            if (f.len != size || !same_bytes(f.data, plain)) continue;
            f.chosen = choices[i].chosen;
            f.copy_key = c.key;
            f.before_step = choices[i].before_step;
            f.after = state[stream];
            f.numbered_before_rewind = next[n].renumbered;
            f.lost_ports = next[n].ports;
            state[stream] = saved;
            return f;
          end
        end
        frontier = next;
      end
      state[stream] = saved;
      return null;
    endfunction

    // Whether a background copy builds every frame alike, so that its frames show no build that a
    // flush took: one length, no PRBS payload and every modifier at one value.
    function bit copy_fixed(int stream, string key);
      int version;
      int tmpl;
      int index;
      stg_desc d;
      stg_tmpl t;
      if ($sscanf(key, "%d/%d/%d", version, tmpl, index) != 3 || !desc_hist.exists(stream)) return 0;
      d = null;
      for (int i = 0; i < desc_hist[stream].size(); i++) if (desc_hist[stream][i].version == version) d = desc_hist[stream][i].desc;
      if (d == null || !tmpl_hist.exists(tmpl) || index < 0 || index >= tmpl_hist[tmpl].size()) return 0;
      t = tmpl_hist[tmpl][index].tmpl;
      if (d.len_mode() != LEN_FIXED && d.len_max() > d.len_min()) return 0;
      if (prbs_order(d.pay_mode()) != 0) return 0;
      for (int k = 0; k < MODS; k++) begin
        logic [31:0] pos;
        logic [31:0] op_word;
        logic [31:0] step;
        logic [31:0] min;
        logic [31:0] max;
        pos = t.layout[(L_MOD_POS >> 2) + k];
        if (!pos[L_MOD_POS_EN]) continue;
        op_word = t.moddef[4*k];
        step = t.moddef[4*k+1];
        min = t.moddef[4*k+2];
        max = t.moddef[4*k+3];
        case (stg_mod_op_e'(op_word[2:0]))
          MOD_INC, MOD_DEC: if (step != 0 && min < max) return 0;
          MOD_RAND: if (min < max) return 0;
          MOD_LIST: if (op_word[F_OP_LIST_LSB+:4] != 0) return 0;
          default: ;
        endcase
      end
      return 1;
    endfunction

    static function bit same_bytes(const ref byte unsigned a[$], const ref byte unsigned b[$]);
      if (a.size() != b.size()) return 0;
      foreach (a[i]) if (a[i] != b[i]) return 0;
      return 1;
    endfunction

    // A background frame built before a step's event word and sent after the rewind of its stream
    // carries a number of the old run, while the rewound number waits for the next frame built.
    function void accept_be(stg_frame f);
      stg_stream_state rewound;
      be_bytes_since_step[f.stream] = (be_bytes_since_step.exists(f.stream) ? be_bytes_since_step[f.stream] : 0) + f.len;

      // a held frame leaves the stream's own state alone, and passes older held copies
      if (f.old_copy) begin
        int at;
        held_state[f.stream] = f.after.copy();
        at = 0;
        for (int i = 0; i < held_copies[f.stream].size(); i++) if (held_copies[f.stream][i].key == f.copy_key) at = i;
        held_copies[f.stream] = held_copies[f.stream][at:$];
        if ($signed(f.after.seq - held_end[f.stream]) >= 0) begin
          held_state.delete(f.stream);
          held_end.delete(f.stream);
          held_copies.delete(f.stream);
        end
        return;
      end

      rewound = stream_state(f.stream);
      state[f.stream] = f.after.copy();
      if (f.numbered_before_rewind) begin
        before_rewind[f.stream].seq = f.after.seq;
        before_rewind[f.stream].inj_phase = f.after.inj_phase;
        before_rewind[f.stream].inj_done = f.after.inj_done;
        state[f.stream].seq = rewound.seq;
        state[f.stream].inj_phase = rewound.inj_phase;
        state[f.stream].inj_done = rewound.inj_done;
      end else begin
        before_rewind.delete(f.stream);
      end

      // frames of a stream leave in the order their jobs were made, so older copies of the old line
      // are passed
      if (be_before_step.exists(f.stream)) begin
        int at;
        at = -1;
        for (int i = 0; i < be_before_step[f.stream].size(); i++) if (be_before_step[f.stream][i].key == f.copy_key) at = i;
        if (at < 0) be_before_step.delete(f.stream);
        else if (f.before_step) be_before_step[f.stream] = be_before_step[f.stream][at:$];
      end
      if (f.before_step) return;

      // A frame that can have been made before the latest step leaves no floor. Its job was made in
      // the old line, or before the first event of a pair, and a time of the line it arrives in can
      // lie above the request times of later frames, which may still fall below a pending change.
      if (be_before_step.exists(f.stream) && be_bytes_since_step[f.stream] - f.len <= be_before_step_bytes) return;
      if (!be_floor.exists(f.stream) || f.chosen > be_floor[f.stream]) be_floor[f.stream] = f.chosen;
    endfunction

    function stg_frame build(int port, int stream, stg_desc d, int version, fixed_t sched, bit be,
                             stg_tmpl tmpl_copy = null);
      stg_frame f;
      stg_tmpl t;
      stg_stream_state st;
      int len;
      int order;
      bit inject;
      stg_inj_e inj;
      logic [31:0] seq;

      f = new();
      t = (tmpl_copy != null) ? tmpl_copy : tmpl_at(d.tmpl(), sched);
      if (t == null) begin
        error($sformatf("stream %0d uses template %0d, which was never committed", stream, d.tmpl()));
        t = new();
      end
      st = stream_state(stream);
      f.start_state = st.copy();
      if (!be) before_rewind.delete(stream);

      // a rewind to this frame restores the injection counters it found, not the zeros of a restart
      f.inj_phase_before = st.inj_phase;
      f.inj_done_before = st.inj_done;

      // build state restarts at the first frame of a newly committed descriptor copy; a frame of an
      // older copy built after it runs on from the state the newer frames left
      if (!st.valid || version > st.version) begin
        st.valid = 1;
        st.version = version;
        st.len_next = d.len_min();
        st.len_x = 32'h2545_F491 ^ {16'h0, stream[11:0], 4'd8};
        st.prbs = 32'hFFFF_FFFF;
        st.prbs_saved_order = 0;
        st.inj_phase = 0;
        st.inj_done = 0;
        for (int k = 0; k < MODS; k++) begin
          st.mod_value[k] = mod_seed(t, stream, k);
        end
      end

      if (st.inj_restart != 0 && version == st.inj_restart) begin
        st.inj_phase = 0;
        st.inj_done = 0;
        st.inj_restart = 0;
      end

      f.seq_before = st.seq;

      // length
      case (d.len_mode())
        LEN_INCR: begin
          if (d.len_max() < d.len_min()) st.len_next = d.len_min();
          if (st.len_next < d.len_min() || st.len_next > d.len_max()) st.len_next = d.len_min();
          len = st.len_next;
          st.len_next = (len + 1 > d.len_max()) ? d.len_min() : len + 1;
        end
        LEN_RAND: begin
          st.len_x = xorshift32(st.len_x);
          len = (d.len_max() < d.len_min()) ? d.len_min() : int'(draw_range(st.len_x, d.len_min(), d.len_max()));
        end
        default: len = d.len_min();
      endcase

      // error injection
      seq = st.seq;
      inj = d.inj_kind();
      inject = 0;
      if (inj != INJ_NONE && d.inj_n() > 0 && (d.inj_count() == 0 || st.inj_done < d.inj_count())) begin
        if (st.inj_phase + 1 >= d.inj_n()) begin
          inject = 1;
          st.inj_phase = 0;
          st.inj_done++;
        end else begin
          st.inj_phase++;
        end
      end
      if (inject && inj == INJ_RUNT) len = LEN_RUNT;
      if (inject && inj == INJ_OVERSIZE) len = LEN_OVERSIZE;
      if (inject && inj == INJ_SKIP_SEQ) begin
        seq = st.seq + 1;
        st.seq += 2;
      end else begin
        st.seq += 1;
      end

      f.port = port;
      f.stream = stream;
      f.version = version;
      f.be = be;
      f.ts_flag = d.ts_flag();
      f.seq = seq;
      f.sched = sched;
      f.len = len;
      f.bad_fcs = inject && inj == INJ_BAD_FCS;
      f.sig_off = t.flag(L_FLAG_SIG) ? t.sig_off() : -1;

      // payload over every byte position, then the header on top
      f.data.delete();
      order = prbs_order(d.pay_mode());
      if (order != 0) begin
        logic [31:0] s;
        logic [31:0] mask;
        int tap;
        mask = (32'h1 << order) - 1;
        tap = prbs_tap(order);
        // a state saved by a frame of another order is not used
        s = (st.prbs_saved_order == order) ? st.prbs & mask : mask;
        if (s == 0) s = mask;
        for (int i = 0; i < len - 4; i++) begin
          byte unsigned value;
          value = 0;
          for (int b = 0; b < 8; b++) begin
            logic bit_new;
            bit_new = s[order-1] ^ s[tap-1];
            s = ((s << 1) | 32'(bit_new)) & mask;
            value[b] = bit_new;
          end
          f.data.push_back(value);
        end
        st.prbs = s;
        st.prbs_saved_order = order;
      end else if (d.pay_mode() == PAY_INCR) begin
        for (int i = 0; i < len - 4; i++) f.data.push_back(8'(i));
      end else begin
        logic [31:0] w;
        w = d.pay_word();
        for (int i = 0; i < len - 4; i++) f.data.push_back(w[8*(i%4)+:8]);
      end

      for (int i = 0; i < t.hdr_len() && i < len - 4; i++) f.data[i] = t.header_byte(i);

      // field modifiers
      for (int k = 0; k < MODS; k++) begin
        logic [31:0] pos;
        logic [31:0] value;
        pos = t.layout[(L_MOD_POS >> 2) + k];
        if (pos[L_MOD_POS_EN]) begin
          mod_step(t, st, stream, k, value);
          put_be(f.data, int'(pos[6:0]), 64'(value), int'(pos[9:8]) + 1);
        end
      end

      // lengths, signature placeholders, then checksums
      if (t.flag(L_FLAG_IPV4)) put_be(f.data, t.ipv4_off() + 2, 64'(len - 4 - t.ipv4_off()), 2);
      if (t.flag(L_FLAG_UDP_LEN)) put_be(f.data, t.udp_off() + 4, 64'(len - 4 - t.udp_off()), 2);
      if (f.sig_off >= 0) begin
        logic [15:0] flags;
        flags = 16'(SIG_MAGIC);
        flags[SIG_FLAG_BE] = be;
        flags[SIG_FLAG_TS] = f.ts_flag;
        put_be(f.data, f.sig_off + SIG_FLAGS_OFF, 64'(flags), 2);
        put_be(f.data, f.sig_off + SIG_STREAM_OFF, 64'(stream), 2);
        put_be(f.data, f.sig_off + SIG_SEQ_OFF, 64'(seq), 4);
        put_be(f.data, f.sig_off + SIG_TIME_OFF, 0, 6);
        put_be(f.data, f.sig_off + SIG_TIME_OFF + 6, 0, 4);
        put_be(f.data, f.sig_off + SIG_COMP_OFF, 0, 2);
      end
      if (t.flag(L_FLAG_IPV4)) begin
        int o;
        o = t.ipv4_off();
        put_be(f.data, o + 10, 0, 2);
        put_be(f.data, o + 10, 64'(~csum_fold(csum_add(0, f.data, o, o + 19))), 2);
      end
      if (t.flag(L_FLAG_UDP_CSUM)) begin
        int o;
        int u;
        logic [31:0] sum;
        logic [15:0] result;
        o = t.ipv4_off();
        u = t.udp_off();
        put_be(f.data, u + 6, 0, 2);
        sum = csum_add(0, f.data, o + 12, o + 19);
        sum += 32'(get_be(f.data, o + 9, 1));
        sum += 32'(get_be(f.data, u + 4, 2));
        sum = csum_add(sum, f.data, u, len - 5);
        result = ~csum_fold(sum);
        put_be(f.data, u + 6, 64'(result == 0 ? 16'hFFFF : result), 2);
      end
      return f;
    endfunction

    // one word per modifier holds the next value, the next list index or the random state, and a
    // template commit that changes the operation hands the word over as it stands
    function logic [31:0] mod_seed(stg_tmpl t, int stream, int k);
      case (stg_mod_op_e'(t.moddef[4*k][2:0]))
        MOD_DEC: return t.moddef[4*k+3];
        MOD_RAND: return 32'h2545_F491 ^ {16'h0, stream[11:0], 4'(k)};
        MOD_LIST: return '0;
        default: return t.moddef[4*k+2];
      endcase
    endfunction

    // value of modifier k for this frame, and the word for the next; with F_MIN above F_MAX the word
    // holds the one value that every frame carries
    function void mod_step(stg_tmpl t, stg_stream_state st, int stream, int k, output logic [31:0] value);
      logic [31:0] op_word;
      logic [31:0] step;
      logic [31:0] min;
      logic [31:0] max;
      logic [32:0] next;
      logic [31:0] last;
      op_word = t.moddef[4*k];
      step = t.moddef[4*k+1];
      min = t.moddef[4*k+2];
      max = t.moddef[4*k+3];
      last = 32'(op_word[F_OP_LIST_LSB+:4]);
      case (stg_mod_op_e'(op_word[2:0]))
        MOD_INC: begin
          if (min > max) begin
            value = min;
            st.mod_value[k] = min;
            return;
          end
          if (st.mod_value[k] < min || st.mod_value[k] > max) st.mod_value[k] = min;
          value = st.mod_value[k];
          next = 33'(value) + 33'(step);
          st.mod_value[k] = (next[32] || next[31:0] > max) ? min : next[31:0];
        end
        MOD_DEC: begin
          if (min > max) begin
            value = max;
            st.mod_value[k] = max;
            return;
          end
          if (st.mod_value[k] < min || st.mod_value[k] > max) st.mod_value[k] = max;
          value = st.mod_value[k];
          next = 33'(value) - 33'(step);
          st.mod_value[k] = (next[32] || next[31:0] < min) ? max : next[31:0];
        end
        MOD_RAND: begin
          if (st.mod_value[k] == 0) st.mod_value[k] = mod_seed(t, stream, k);
          st.mod_value[k] = xorshift32(st.mod_value[k]);
          value = (min > max) ? min : draw_range(st.mod_value[k], min, max);
        end
        MOD_LIST: begin
          if (st.mod_value[k] > last) st.mod_value[k] = 0;
          value = t.list[LIST_LEN*k+int'(st.mod_value[k])];
          st.mod_value[k] = (st.mod_value[k] == last) ? 0 : st.mod_value[k] + 1;
        end
        default: begin
          value = '0;
        end
      endcase
    endfunction
  endclass

endpackage
