// Imst-DSM ordering checker

`ifndef IMD_ORDER_PKG_SV
`define IMD_ORDER_PKG_SV

package imd_order_pkg;
  import imd_pkg::*;

  localparam longint Never = 64'h3fff_ffff_ffff_ffff;

  typedef enum int {
    OrdWrite,
    OrdRead,
    OrdFence,
    OrdFlip
  } ord_kind_e;

  // One access, fence or barrier flip of an execution. Cycles are those of the ports: accept is
  // the cycle the command was taken, complete the cycle its last response beat was taken
  typedef struct {
    ord_kind_e   kind;
    string       name;
    int          sm;
    bit          local_port;
    bit          bulk;
    int          dest;
    int          word;
    logic [31:0] value;
    longint      accept;
    longint      complete;
    bit          is_release;
    bit          is_acquire;
    scope_e      scope;
    int          arrive_flip;
    int          wait_flip;
    int          count_flip;
  } ord_event_t;

  // Recording is on while an ordering test runs
  bit order_active;

  // Device-scope fences outstanding per SM, and the L1 handshakes seen
  // A handshake is clean when its request rose with the acknowledge low
  typedef struct {
    longint raised;
    longint acked;
    longint lowered;
    bit     clean;
  } l1_handshake_t;

  int unsigned device_releases[MaxSms];
  int unsigned device_acquires[MaxSms];
  l1_handshake_t l1_drains[MaxSms][$];
  l1_handshake_t l1_invalidates[MaxSms][$];

  class imd_order_check;
    ord_event_t events[$];
    logic [31:0] initial_value[longint];
    string reason;

    // Perform window of every event and the order edges between them
    longint lo[$];
    longint hi[$];
    int edge_from[$];
    int edge_to[$];

    function void clear();
      events.delete();
      initial_value.delete();
      reason = "";
    endfunction

    function ord_event_t blank(ord_kind_e kind, string name);
      ord_event_t event_entry;
      event_entry.kind = kind;
      event_entry.name = name;
      event_entry.sm = -1;
      event_entry.local_port = 1'b0;
      event_entry.bulk = 1'b0;
      event_entry.dest = -1;
      event_entry.word = -1;
      event_entry.value = '0;
      event_entry.accept = 0;
      event_entry.complete = Never;
      event_entry.is_release = 1'b0;
      event_entry.is_acquire = 1'b0;
      event_entry.scope = ScopeCluster;
      event_entry.arrive_flip = -1;
      event_entry.wait_flip = -1;
      event_entry.count_flip = -1;
      return event_entry;
    endfunction

    function longint key(int dest, int word);
      return longint'(dest) * 65536 + word;
    endfunction

    // Words start from a known value, zero unless set
    function void set_initial(int dest, int word, logic [31:0] value);
      initial_value[key(dest, word)] = value;
    endfunction

    function int add(ord_event_t event_entry);
      events.push_back(event_entry);
      return events.size() - 1;
    endfunction

    function int write(string name, int sm, int dest, int word, logic [31:0] value,
                       longint accept, bit local_port = 1'b0, int count_flip = -1);
      ord_event_t event_entry = blank(OrdWrite, name);
      event_entry.sm = sm;
      event_entry.dest = dest;
      event_entry.word = word;
      event_entry.value = value;
      event_entry.accept = accept;
      event_entry.local_port = local_port;
      event_entry.count_flip = count_flip;
      return add(event_entry);
    endfunction

    // Bulk-copy data, performed between the copy's acceptance and its completion
    function int bulk_write(string name, int sm, int dest, int word, logic [31:0] value,
                            longint accept, longint complete, int count_flip = -1);
      ord_event_t event_entry = blank(OrdWrite, name);
      event_entry.sm = sm;
      event_entry.bulk = 1'b1;
      event_entry.dest = dest;
      event_entry.word = word;
      event_entry.value = value;
      event_entry.accept = accept;
      event_entry.complete = complete;
      event_entry.count_flip = count_flip;
      return add(event_entry);
    endfunction

    function int read(string name, int sm, int dest, int word, logic [31:0] value, longint accept,
                      longint complete, bit local_port = 1'b0);
      ord_event_t event_entry = blank(OrdRead, name);
      event_entry.sm = sm;
      event_entry.dest = dest;
      event_entry.word = word;
      event_entry.value = value;
      event_entry.accept = accept;
      event_entry.complete = complete;
      event_entry.local_port = local_port;
      return add(event_entry);
    endfunction

    // Fences, cluster-barrier operations, barrier waits and exits
    function int fence(string name, int sm, bit is_release, bit is_acquire, scope_e scope,
                       longint accept, longint complete, int arrive_flip = -1,
                       int wait_flip = -1);
      ord_event_t event_entry = blank(OrdFence, name);
      event_entry.sm = sm;
      event_entry.is_release = is_release;
      event_entry.is_acquire = is_acquire;
      event_entry.scope = scope;
      event_entry.accept = accept;
      event_entry.complete = complete;
      event_entry.arrive_flip = arrive_flip;
      event_entry.wait_flip = wait_flip;
      return add(event_entry);
    endfunction

    // A barrier phase flip, no earlier than the last update or arrival that causes it
    function int flip(string name, longint earliest);
      ord_event_t event_entry = blank(OrdFlip, name);
      event_entry.accept = earliest;
      return add(event_entry);
    endfunction

    // Acceptance order on one SM; the local port goes first within a cycle
    function bit accepted_before(ord_event_t a, ord_event_t b);
      if (a.accept != b.accept) return a.accept < b.accept;
      return a.local_port && !b.local_port;
    endfunction

    function bit in_scope(ord_event_t write_event, ord_event_t fence_event);
      if (fence_event.scope == ScopeBlock) return write_event.dest == fence_event.sm;
      return 1'b1;
    endfunction

    // A release also covers every write that an earlier release of the same SM covered. In the
    // same batch it waits for the widest scope, and in a later batch its epoch change waits for
    // every write of the epochs before it.
    function bit covered_earlier(int a, int f);
      foreach (events[g]) begin
        if (events[g].kind != OrdFence || !events[g].is_release) continue;
        if (events[g].sm != events[f].sm || g == f) continue;
        if (!accepted_before(events[a], events[g]) || !accepted_before(events[g], events[f]))
          continue;
        if (in_scope(events[a], events[g])) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit is_access(ord_event_t event_entry);
      return event_entry.kind inside {OrdWrite, OrdRead};
    endfunction

    function void order(int a, int b);
      edge_from.push_back(a);
      edge_to.push_back(b);
    endfunction

    function string label(int i);
      ord_event_t e = events[i];
      if (e.kind == OrdFlip) return e.name;
      if (e.kind == OrdFence) return $sformatf("%s (SM %0d)", e.name, e.sm);
      return $sformatf("%s (SM %0d, SM %0d word %0d = %h)", e.name, e.sm, e.dest, e.word, e.value);
    endfunction

    // Decide whether one serial order of performs fits every rule; returns 1 when it does
    function bit allowed();
      int count = events.size();
      lo.delete();
      hi.delete();
      edge_from.delete();
      edge_to.delete();
      reason = "";

      // Perform windows from the ports
      foreach (events[i]) begin
        lo.push_back(events[i].accept);
        hi.push_back(events[i].kind == OrdFence ? Never : events[i].complete);
      end

      // Releases, acquires and barrier waits
      foreach (events[f]) begin
        if (events[f].kind != OrdFence) continue;
        if (events[f].wait_flip >= 0 && events[f].complete < hi[events[f].wait_flip]) begin
          hi[events[f].wait_flip] = events[f].complete;
        end
        foreach (events[a]) begin
          if (events[a].sm != events[f].sm || !is_access(events[a])) continue;
          if (!accepted_before(events[a], events[f])) continue;
          if (events[f].is_release && events[a].kind == OrdWrite &&
              (in_scope(events[a], events[f]) || covered_earlier(a, f))) begin
            if (events[f].complete < hi[a]) hi[a] = events[f].complete;
            if (events[f].arrive_flip >= 0) order(a, events[f].arrive_flip);
          end
          if (events[f].is_acquire && events[a].kind == OrdRead && events[f].complete < hi[a]) begin
            hi[a] = events[f].complete;
          end
        end
      end

      // Barrier counts are taken after the data they stand for
      foreach (events[w]) begin
        if (events[w].kind == OrdWrite && events[w].count_flip >= 0) order(w, events[w].count_flip);
      end

      // One SM's accesses to one word, in acceptance order
      foreach (events[a]) begin
        if (!is_access(events[a]) || events[a].bulk) continue;
        foreach (events[b]) begin
          if (a == b || !is_access(events[b]) || events[b].bulk) continue;
          if (events[a].sm != events[b].sm || events[a].dest != events[b].dest) continue;
          if (events[a].word != events[b].word) continue;
          if (events[a].kind == OrdRead && events[b].kind == OrdRead) continue;
          if (accepted_before(events[a], events[b])) order(a, b);
        end
      end

      // Reads from a write, or from before every write
      foreach (events[r]) begin
        longint word_key;
        logic [31:0] start;
        int source = -1;
        int writers = 0;
        if (events[r].kind != OrdRead) continue;
        word_key = key(events[r].dest, events[r].word);
        start = initial_value.exists(word_key) ? initial_value[word_key] : 32'h0;
        foreach (events[w]) begin
          if (events[w].kind != OrdWrite || key(events[w].dest, events[w].word) != word_key)
            continue;
          writers++;
          if (events[w].value == events[r].value) source = w;
        end
        if (source >= 0) begin
          order(source, r);
          if (writers > 1) continue;
        end else if (events[r].value == start) begin
          foreach (events[w]) begin
            if (events[w].kind == OrdWrite && key(events[w].dest, events[w].word) == word_key)
              order(r, w);
          end
        end else begin
          reason = $sformatf("%s read a value that was never written", label(r));
          return 1'b0;
        end
      end

      // Every edge is a strict order, so any cycle is forbidden
      begin
        int incoming[$];
        int ready[$];
        int done = 0;
        for (int i = 0; i < count; i++) incoming.push_back(0);
        foreach (edge_to[e]) incoming[edge_to[e]]++;
        for (int i = 0; i < count; i++) if (incoming[i] == 0) ready.push_back(i);
        while (ready.size() != 0) begin
          int node = ready.pop_front();
          done++;
          foreach (edge_from[e]) begin
            if (edge_from[e] != node) continue;
            incoming[edge_to[e]]--;
            if (incoming[edge_to[e]] == 0) ready.push_back(edge_to[e]);
          end
        end
        if (done != count) begin
          reason = "reads-from, from-read and same-word program order form a cycle";
          for (int i = 0; i < count; i++) begin
            if (incoming[i] != 0) reason = {reason, "\n      through ", label(i)};
          end
          return 1'b0;
        end
      end

      // Push the windows along the edges
      for (int pass = 0; pass <= count; pass++) begin
        bit changed = 1'b0;
        foreach (edge_from[e]) begin
          int a = edge_from[e];
          int b = edge_to[e];
          if (lo[a] > lo[b]) begin
            lo[b] = lo[a];
            changed = 1'b1;
          end
          if (hi[b] < hi[a]) begin
            hi[a] = hi[b];
            changed = 1'b1;
          end
        end
        foreach (lo[i]) begin
          if (lo[i] > hi[i]) begin
            reason = $sformatf(
                "%s must be performed after cycle %0d and by cycle %0d", label(i), lo[i], hi[i]);
            return 1'b0;
          end
        end
        if (!changed) return 1'b1;
      end
      return 1'b1;
    endfunction

    // Name the events, for a failure report
    function string listing();
      string text = "";
      foreach (events[i]) begin
        text = {
          text,
          $sformatf(
              "\n    %0d: %s accepted %0d completed %0d",
              i,
              label(i),
              events[i].accept,
              events[i].complete
          )
        };
      end
      return text;
    endfunction
  endclass

endpackage

`endif
