package wk_tracker_model_pkg;
  import wk_pkg::*;

  // expiry window after the grant when no end is held back, and the containment step bound
  localparam longint EXPIRY_MIN_EXTRA = 2;
  localparam longint EXPIRY_MAX_EXTRA = 65;
  localparam longint TAGS_DONE_CYCLES = 68;
  localparam longint RESULT_LATENCY = 3;

  // a completion header as the bridge presents it
  typedef struct {
    int tag;
    int requester_id;
    int port;
    int status;
    bit poisoned;
    int byte_count;
    int lower_addr;
    int length;
  } cpl_t;

  typedef struct {
    bit     busy;
    int     gen;
    int     port;
    bit     is_config;
    bit     is_write;
    int     ctx;
    int     remaining;
    int     lower_addr;
    longint granted_at;
    longint timeout_cycles;
    int     prescale;
    longint stall_at;
    bit     timed;
    bit     late_reported;
    bit     departed;
    bit     queued;
    bit     purged;
    bit     dropped;
  } tag_t;

  function automatic int byte_count_value(int byte_count);
    return (byte_count == 0) ? 4096 : byte_count;
  endfunction

  function automatic longint timeout_cycles(int prescale, int timeout);
    return (longint'(prescale) + 1) * ((timeout == 0) ? longint'(1) : longint'(timeout));
  endfunction

  class tracker_model;
    tag_t   tags       [NUM_TAGS];
    longint stalls;
    int     timeouts;
    int     contained;
    int     finals;
    int     unexpected;
    int     departures;
    int     kills;
    int     purged_ends;
    int     dropped_ends;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (tags[index]) begin
        tags[index] = '{default: 0};
      end
      stalls = 0;
      timeouts = 0;
      contained = 0;
      finals = 0;
      unexpected = 0;
      departures = 0;
      kills = 0;
      purged_ends = 0;
      dropped_ends = 0;
    endfunction

    function int outstanding();
      int count = 0;
      foreach (tags[index]) count += int'(tags[index].busy);
      return count;
    endfunction

    // a prescale change moves the expiry of outstanding requests, so their window is not checked
    function void prescale_changed();
      foreach (tags[index]) tags[index].timed = 1'b0;
    endfunction

    function string grant(longint cycle, int tag, bit is_config, bit is_write, int port,
                          int byte_count, int lower_addr, int ctx, int prescale, int timeout);
      int index = tag % NUM_TAGS;
      int gen = tag / NUM_TAGS;
      if (tags[index].busy) return $sformatf("tag %0d granted while in use", index);
      if (tags[index].queued) begin
        return $sformatf("tag %0d granted while its last request is in input 8", index);
      end
      if (tags[index].gen != gen) begin
        return $sformatf("tag %0d granted with generation %0d, expected %0d", index, gen,
                         tags[index].gen);
      end
      tags[index].busy = 1'b1;
      tags[index].port = port;
      tags[index].is_config = is_config;
      tags[index].is_write = is_write;
      tags[index].ctx = ctx;
      tags[index].remaining = byte_count_value(byte_count);
      tags[index].lower_addr = lower_addr;
      tags[index].granted_at = cycle;
      tags[index].timeout_cycles = timeout_cycles(prescale, timeout);
      tags[index].prescale = prescale;
      tags[index].stall_at = stalls;
      tags[index].timed = 1'b1;
      tags[index].late_reported = 1'b0;
      tags[index].departed = 1'b0;
      tags[index].purged = 1'b0;
      tags[index].dropped = 1'b0;
      return "";
    endfunction

    // A request dropped toward a blocked port before it entered input 8 is to
    // be ended. A drop of a tag ending in the same cycle is allowed and changes nothing.
    function string drop(int tag);
      int index = tag % NUM_TAGS;
      int gen = tag / NUM_TAGS;
      if (!tags[index].busy || tags[index].gen != gen) return "";
      if (tags[index].queued) return $sformatf("tag %0h dropped after it entered input 8", tag);
      tags[index].dropped = 1'b1;
      return "";
    endfunction

    // a request taken by input 8 holds its index until it is checked on leaving or flushed
    function string enter(int index);
      if (!tags[index].busy) return $sformatf("tag %0d entered input 8 while not in use", index);
      tags[index].queued = 1'b1;
      return "";
    endfunction

    function void flush(int port);
      foreach (tags[index]) begin
        if (tags[index].port == port) tags[index].queued = 1'b0;
      end
    endfunction

    // input 8 reinitialized: its queued requests are to be ended, and every index it held is freed
    function void purge();
      foreach (tags[index]) begin
        if (tags[index].queued && tags[index].busy) tags[index].purged = 1'b1;
        tags[index].queued = 1'b0;
      end
    endfunction

    // input 8 holds no request, so no index is held for one
    function void release_queued();
      foreach (tags[index]) tags[index].queued = 1'b0;
    endfunction

    function bit held(int index);
      return tags[index].busy || tags[index].queued;
    endfunction

    // a request may leave input 8 once, while its tag is held and not ending in the same cycle
    function string depart(int tag, bit live, bit ending);
      int index = tag % NUM_TAGS;
      int gen = tag / NUM_TAGS;
      bit want = tags[index].busy && tags[index].gen == gen && !tags[index].departed && !ending;
      tags[index].queued = 1'b0;
      if (live !== want) begin
        return $sformatf("departure of tag %0h: live %0b, expected %0b", tag, live, want);
      end
      if (want) begin
        tags[index].departed = 1'b1;
        departures++;
      end else begin
        kills++;
      end
      return "";
    endfunction

    // expected outcome of a completion committed now and transferred at transfer_cycle
    function void verdict(cpl_t cpl, longint transfer_cycle, output bit match, output bit final_cpl,
                          output bit error, output int bytes);
      int   index = cpl.tag % NUM_TAGS;
      int   gen = cpl.tag / NUM_TAGS;
      tag_t entry = tags[index];
      match = entry.busy && entry.granted_at <= transfer_cycle && entry.gen == gen &&
          cpl.requester_id == 0 && cpl.port == entry.port &&
          byte_count_value(cpl.byte_count) == entry.remaining && cpl.lower_addr == entry.lower_addr;
      bytes = (cpl.length == 0) ? 0 : cpl.length * 4 - cpl.lower_addr % 4;
      error = cpl.status != int'(CPL_SC) || cpl.poisoned || (cpl.length == 0 && !entry.is_write);
      final_cpl = error || entry.is_config || entry.is_write || bytes >= entry.remaining;
    endfunction

    function string result(cpl_t cpl, longint transfer_cycle, bit match, bit final_cpl, bit error,
                           bit is_config, bit is_write, int ctx);
      int index = cpl.tag % NUM_TAGS;
      bit want_match;
      bit want_final;
      bit want_error;
      int bytes;
      verdict(cpl, transfer_cycle, want_match, want_final, want_error, bytes);
      if (match !== want_match) begin
        return $sformatf("completion for tag %0h: match %0b, expected %0b", cpl.tag, match,
                         want_match);
      end
      if (!want_match) begin
        unexpected++;
        return "";
      end
      if (final_cpl !== want_final || error !== want_error) begin
        return $sformatf(
            "completion for tag %0h: final %0b error %0b, expected %0b %0b",
            cpl.tag,
            final_cpl,
            error,
            want_final,
            want_error
        );
      end
      if (is_config !== tags[index].is_config || is_write !== tags[index].is_write ||
          ctx != tags[index].ctx) begin
        return $sformatf("completion for tag %0h: request fields %0b %0b %0h", cpl.tag, is_config,
                         is_write, ctx);
      end
      if (want_final) begin
        tags[index].busy = 1'b0;
        finals++;
      end else begin
        tags[index].remaining -= bytes;
        tags[index].lower_addr = (tags[index].lower_addr / 4 * 4 + cpl.length * 4) % 128;
      end
      return "";
    endfunction

    function string end_event(longint cycle, int tag, bit timeout, int port, bit is_config,
                              bit is_write, int ctx, bit tags_valid, int tags_port);
      int     index = tag % NUM_TAGS;
      int     gen = tag / NUM_TAGS;
      tag_t   entry = tags[index];
      longint elapsed = cycle - entry.granted_at;
      if (!entry.busy || entry.gen != gen) return $sformatf("end of tag %0h, not in use", tag);
      if (port != entry.port || is_config !== entry.is_config || is_write !== entry.is_write ||
          ctx != entry.ctx) begin
        return $sformatf("end of tag %0h: fields %0d %0b %0b %0h", tag, port, is_config, is_write,
                         ctx);
      end
      if (timeout) begin
        if (entry.timed && (elapsed < entry.timeout_cycles + EXPIRY_MIN_EXTRA ||
            elapsed > entry.timeout_cycles + longint'(entry.prescale) + EXPIRY_MAX_EXTRA +
            (stalls - entry.stall_at))) begin
          return $sformatf(
              "tag %0h timed out %0d cycles after its grant, timeout %0d cycles",
              tag,
              elapsed,
              entry.timeout_cycles
          );
        end
        timeouts++;
      end else if (entry.purged) begin
        purged_ends++;
      end else if (entry.dropped) begin
        dropped_ends++;
      end else begin
        if (!tags_valid || tags_port != entry.port) begin
          return $sformatf("tag %0h ended by containment of port %0d", tag, entry.port);
        end
        contained++;
      end
      tags[index].busy = 1'b0;
      tags[index].purged = 1'b0;
      tags[index].dropped = 1'b0;
      tags[index].gen  = (gen + 1) % 4;
      return "";
    endfunction

    function string overdue(longint cycle);
      foreach (tags[index]) begin
        if (tags[index].busy && tags[index].timed && !tags[index].late_reported &&
            cycle - tags[index].granted_at > tags[index].timeout_cycles + longint'(tags[index].prescale) +
            EXPIRY_MAX_EXTRA + (stalls - tags[index].stall_at)) begin
          tags[index].late_reported = 1'b1;
          return $sformatf(
              "tag %0d still outstanding %0d cycles after its grant",
              index,
              cycle - tags[index].granted_at
          );
        end
      end
      return "";
    endfunction

  endclass

endpackage
