package cal_model_pkg;

  localparam logic [127:0] NS_PER_SEC_WIDE = 128'd1_000_000_000;

  typedef logic [127:0] lin_t;

  function automatic lin_t to_linear(stg_pkg::stg_time_t t);
    return 128'(t.sec) * NS_PER_SEC_WIDE + 128'(t.ns);
  endfunction

  function automatic stg_pkg::stg_time_t from_linear(lin_t value);
    stg_pkg::stg_time_t t;
    t.sec = 48'(value / NS_PER_SEC_WIDE);
    t.ns = 32'(value % NS_PER_SEC_WIDE);
    return t;
  endfunction

  // first boundary base + k * cycle (k >= 0) at or after the change time
  function automatic lin_t swap_instant(lin_t change, lin_t base, longint unsigned cycle);
    lin_t rem;
    if (change <= base) begin
      return base;
    end
    rem = (change - base) % 128'(cycle);
    return (rem == 0) ? change : change + 128'(cycle) - rem;
  endfunction

  class calendar;
    lin_t base;
    longint unsigned cycle;
    int count;
    longint unsigned offset[$];
    int stream[$];

    function calendar copy();
      calendar c = new();
      c.base = base;
      c.cycle = cycle;
      c.count = count;
      c.offset = offset;
      c.stream = stream;
      return c;
    endfunction
  endclass

  typedef struct {
    lin_t  time_ns;
    int    stream;
    bit    skip;
    int    calendar_id;
  } item_t;

  // walk of one port: the calendar in force and at most one pending commit
  class port_model;
    calendar current;
    int current_id;
    lin_t cycle_start;
    int index;
    calendar pending;
    int pending_id;
    lin_t pending_swap;
    lin_t current_start;
    calendar previous;
    int previous_id;
    lin_t previous_start;

    function new();
      current = null;
      pending = null;
      current_id = 0;
      pending_id = 0;
      index = 0;
      cycle_start = 0;
    endfunction

    function void commit(calendar c, int id, lin_t swap);
      pending = c;
      pending_id = id;
      pending_swap = swap;
    endfunction

    function void switch_to_pending();
      previous = current;
      previous_id = current_id;
      previous_start = current_start;
      current_start = pending_swap;
      current = pending;
      current_id = pending_id;
      cycle_start = pending_swap;
      index = 0;
      pending = null;
    endfunction

    // next item in walk order; when take is set the walk moves past it. A switch to the
    // pending calendar depends only on the old walk reaching the swap instant, so it is kept
    // even when the item is only looked at.
    function bit next(bit take, output item_t item);
      forever begin
        if (current == null || current.count == 0) begin
          if (pending == null) return 0;
          switch_to_pending();
          continue;
        end
        if (current.offset[index] >= current.cycle) begin
          item.time_ns = cycle_start + 128'(current.cycle);
          item.skip = 1;
        end else begin
          item.time_ns = cycle_start + 128'(current.offset[index]);
          item.skip = 0;
        end
        if (pending != null && item.time_ns >= pending_swap) begin
          switch_to_pending();
          continue;
        end
        item.stream = current.stream[index];
        item.calendar_id = current_id;
        break;
      end
      if (take) begin
        if (index == current.count - 1) begin
          index = 0;
          cycle_start = cycle_start + 128'(current.cycle);
        end else begin
          index = index + 1;
        end
      end
      return 1;
    endfunction

    // after a time step: the walk restarts at the first boundary at or after the point. While
    // a commit is in flight the calendar in force at the point is taken, so a step back before
    // the swap instant restores the old calendar.
    function void reanchor(lin_t point, bit commit_in_flight);
      if (commit_in_flight && pending == null) begin
        pending = current;
        pending_id = current_id;
        pending_swap = current_start;
        current = previous;
        current_id = previous_id;
        current_start = previous_start;
      end
      if (!commit_in_flight && pending != null) begin
        switch_to_pending();
      end
      if (pending != null && pending_swap <= point) begin
        switch_to_pending();
      end
      index = 0;
      if (current != null && current.count != 0) begin
        cycle_start = swap_instant(point, current.base, current.cycle);
      end
    endfunction

    // earliest time of any later emission, or all ones if none is known
    function lin_t next_emission_bound();
      port_model probe;
      item_t item;
      probe = new();
      probe.current = current;
      probe.current_id = current_id;
      probe.cycle_start = cycle_start;
      probe.index = index;
      probe.pending = pending;
      probe.pending_id = pending_id;
      probe.pending_swap = pending_swap;
      probe.current_start = current_start;
      repeat (4096) begin
        if (!probe.next(1, item)) return '1;
        if (!item.skip) return item.time_ns;
      end
      return '1;
    endfunction
  endclass

endpackage
