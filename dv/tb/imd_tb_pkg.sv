// Top-level testbench state and scoreboard

package imd_tb_pkg;
  import imd_pkg::*;
  import imd_ref_pkg::*;

  localparam int unsigned MaxErrors = 20;

  // Run state
  longint unsigned cycle;
  int unsigned errors;
  string first_error;
  string test_name;
  string config_name;
  bit final_check;
  bit verbose;

  // Stimulus per SM
  instr_t issue_q[Sms][$];
  lmem_req_t lmem_q[Sms][$];

  // Port knobs per SM, in percent or cycles
  int unsigned issue_gap_max[Sms];
  int unsigned beat_bubble_pct[Sms];
  int unsigned wrsp_ready_pct[Sms];
  int unsigned lmem_gap_max[Sms];
  int unsigned lmem_gap_min[Sms];
  int unsigned lmem_rsp_ready_pct[Sms];
  int unsigned l1_delay_max;

  // L1 model: cycles it holds an acknowledge before lowering it (0 for a random delay), and
  // whether it keeps its state through a reset of the block, as an L1 outside the block does
  int unsigned l1_ack_hold[Sms];
  bit l1_keep_state;

  // Accepted transfers of the current cycle, applied to the model after the edge
  typedef struct packed {
    logic [SmW-1:0] sm;
    instr_t         in;
    logic [63:0]    command_cycle;
  } issue_event_t;

  typedef struct packed {
    logic [SmW-1:0] sm;
    lmem_req_t      req;
  } lmem_event_t;

  typedef struct packed {
    logic [SmW-1:0] sm;
    wrsp_t          rsp;
  } wrsp_event_t;

  typedef struct packed {
    logic [SmW-1:0] sm;
    lmem_rsp_t      rsp;
  } lrsp_event_t;

  issue_event_t issue_events[$];
  lmem_event_t lmem_events[$];
  wrsp_event_t wrsp_events[$];
  lrsp_event_t lrsp_events[$];

  // Warps completed by cluster-barrier release beats, in order, and the number of such beats
  int unsigned released_waits[Sms][$];
  int unsigned release_beats[Sms];

  // Expected responses
  wexp_t wexp[Sms][Warps];
  bit wpending[Sms][Warps];
  int unsigned wnext_beat[Sms][Warps];
  longint unsigned wissue_cycle[Sms][Warps];
  lexp_t lexp_q[Sms][$];
  bit driver_busy[Sms];
  bit command_taken[Sms];
  bit lmem_busy[Sms];

  // APB transfers, served in order by the host model
  typedef struct packed {
    logic                write;
    logic [ApbAddrW-1:0] addr;
    logic [31:0]         data;
    logic [3:0]          strb;
  } apb_req_t;

  typedef struct packed {
    logic [31:0] data;
    logic        error;
  } apb_rsp_t;

  apb_req_t apb_req_q[$];
  apb_rsp_t apb_rsp_q[$];
  longint unsigned apb_done;
  longint unsigned apb_submitted;

  function automatic void apb_submit(bit write, logic [ApbAddrW-1:0] addr, logic [31:0] data,
                                     logic [3:0] strb);
    apb_req_t req;
    req.write = write;
    req.addr  = addr;
    req.data  = data;
    req.strb  = strb;
    apb_req_q.push_back(req);
    apb_submitted++;
  endfunction

  // Completed responses kept for directed checks
  typedef struct packed {
    status_e             status;
    status_e [Lanes-1:0] lane_status;
    beats_t              data;
  } wseen_t;

  wseen_t wseen[Sms][Warps];
  bit lmem_capture;
  lmem_rsp_t lmem_seen[Sms][$];

  // Statistics
  longint unsigned store_bytes[Sms];
  longint unsigned stores_to[Sms];
  longint unsigned load_words[Sms];
  longint unsigned load_words_from[Sms];
  longint unsigned completions[Sms];
  longint unsigned latency_max;
  longint unsigned latency_min;
  longint unsigned latency_count;
  longint unsigned lmem_accepted[Sms];

  // Report a mismatch
  function automatic void tb_error(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= MaxErrors) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  function automatic void tb_note(string message);
    $display("[%0d] %s: %s", cycle, test_name, message);
  endfunction

  // Clear every queue and expectation, for a reset
  function automatic void tb_flush();
    for (int sm = 0; sm < Sms; sm++) begin
      issue_q[sm].delete();
      lmem_q[sm].delete();
      lexp_q[sm].delete();
      lmem_seen[sm].delete();
      driver_busy[sm] = 1'b0;
      command_taken[sm] = 1'b0;
      lmem_busy[sm]   = 1'b0;
      for (int w = 0; w < Warps; w++) begin
        wpending[sm][w]   = 1'b0;
        wnext_beat[sm][w] = 0;
      end
    end
    issue_events.delete();
    lmem_events.delete();
    wrsp_events.delete();
    lrsp_events.delete();
  endfunction

  function automatic void tb_defaults();
    for (int sm = 0; sm < Sms; sm++) begin
      issue_gap_max[sm]      = 0;
      beat_bubble_pct[sm]    = 0;
      wrsp_ready_pct[sm]     = 100;
      lmem_gap_max[sm]       = 0;
      lmem_gap_min[sm]       = 0;
      lmem_rsp_ready_pct[sm] = 100;
    end
    l1_delay_max = 4;
    l1_keep_state = 1'b0;
    for (int sm = 0; sm < Sms; sm++) l1_ack_hold[sm] = 0;
  endfunction

  function automatic void tb_clear_stats();
    for (int sm = 0; sm < Sms; sm++) begin
      store_bytes[sm]     = 0;
      stores_to[sm]       = 0;
      load_words[sm]      = 0;
      load_words_from[sm] = 0;
      completions[sm]     = 0;
      lmem_accepted[sm]   = 0;
    end
    latency_max   = 0;
    latency_min   = '1;
    latency_count = 0;
  endfunction

  // Nothing queued, in flight or expected
  function automatic bit tb_idle();
    for (int sm = 0; sm < Sms; sm++) begin
      if (issue_q[sm].size() != 0 || lmem_q[sm].size() != 0 || lexp_q[sm].size() != 0) return 0;
      if (driver_busy[sm] || lmem_busy[sm]) return 0;
      for (int w = 0; w < Warps; w++) if (wpending[sm][w]) return 0;
    end
    return issue_events.size() == 0 && lmem_events.size() == 0;
  endfunction

  function automatic bit tb_sm_idle(int unsigned sm);
    if (issue_q[sm].size() != 0 || lmem_q[sm].size() != 0 || lexp_q[sm].size() != 0) return 0;
    if (driver_busy[sm] || lmem_busy[sm]) return 0;
    for (int w = 0; w < Warps; w++) if (wpending[sm][w]) return 0;
    return 1;
  endfunction

  // Count the bytes of an accepted store per destination, for the throughput figures
  function automatic void count_store(int unsigned sm, instr_t in);
    int unsigned bytes = 1 << in.size;
    for (int l = 0; l < Lanes; l++) begin
      if (in.active[l] && issue_check(sm, in, l) == StOk) begin
        store_bytes[sm] += bytes;
        stores_to[node[sm].rank_map[in.lane_addr[l][AddrW-1-:RankW]]] += bytes;
      end
    end
  endfunction

  // Apply the accepted transfers of one cycle, local requests first
  function automatic void tb_apply_cycle();
    for (int sm = 0; sm < Sms; sm++) begin
      foreach (lmem_events[i]) begin
        if (lmem_events[i].sm == sm) begin
          lexp_q[sm].push_back(ref_local(sm, lmem_events[i].req));
          lmem_accepted[sm]++;
        end
      end
      foreach (issue_events[i]) begin
        if (issue_events[i].sm == sm) begin
          wexp_t  exp;
          instr_t in = issue_events[i].in;
          if (in.op == OpStore) count_store(sm, in);
          if (ref_issue(sm, in, exp)) begin
            wexp[sm][in.warp]         = exp;
            wnext_beat[sm][in.warp]   = 0;
            wissue_cycle[sm][in.warp] = issue_events[i].command_cycle;
          end
        end
      end
    end
    lmem_events.delete();
    issue_events.delete();
    foreach (wrsp_events[i]) check_wrsp(wrsp_events[i].sm, wrsp_events[i].rsp);
    wrsp_events.delete();
    foreach (lrsp_events[i]) check_lrsp(lrsp_events[i].sm, lrsp_events[i].rsp);
    lrsp_events.delete();
  endfunction

  function automatic string lane_name(int unsigned sm, wexp_t exp, int unsigned lane);
    return $sformatf("SM %0d warp %0d op %s lane %0d", sm, exp.warp, exp.op.name(), lane);
  endfunction

  // Check one warp response beat against the model
  // A cluster-barrier release beat completes every warp its mask names, and names the lowest
  function automatic void check_wrsp(int unsigned sm, wrsp_t rsp);
    int unsigned lowest = Warps;
    if (rsp.op != OpCbarWait || rsp.warp_mask == '0) begin
      check_wrsp_one(sm, rsp);
      return;
    end
    for (int w = Warps - 1; w >= 0; w--) if (rsp.warp_mask[w]) lowest = w;
    if (lowest != rsp.warp) begin
      tb_error($sformatf("SM %0d: release beat names warp %0d, lowest in mask %h is %0d", sm,
                         rsp.warp, rsp.warp_mask, lowest));
    end
    for (int w = 0; w < Warps; w++) begin
      if (rsp.warp_mask[w]) begin
        wrsp_t member = rsp;
        member.warp = WarpW'(w);
        member.warp_mask = '0;
        check_wrsp_one(sm, member);
        released_waits[sm].push_back(w);
      end
    end
    release_beats[sm]++;
  endfunction

  function automatic void check_wrsp_one(int unsigned sm, wrsp_t rsp);
    int unsigned warp = rsp.warp;
    wexp_t exp;
    int unsigned beat;
    if (!wpending[sm][warp]) begin
      tb_error(
          $sformatf(
          "SM %0d: response for warp %0d with nothing outstanding (op %s)", sm, warp, rsp.op.name()
          ));
      return;
    end
    exp  = wexp[sm][warp];
    beat = wnext_beat[sm][warp];
    if (rsp.op != exp.op) begin
      tb_error($sformatf(
               "SM %0d warp %0d: op %s, expected %s", sm, warp, rsp.op.name(), exp.op.name()));
    end
    if (rsp.beat != 2'(beat) || rsp.last != (beat == int'(exp.beats) - 1)) begin
      tb_error($sformatf(
               "SM %0d warp %0d: beat %0d last %0d, expected beat %0d of %0d",
               sm,
               warp,
               rsp.beat,
               rsp.last,
               beat,
               exp.beats
               ));
    end
    if (rsp.warp_mask != '0) begin
      tb_error($sformatf(
               "SM %0d warp %0d: warp_mask %h on a plain completion", sm, warp, rsp.warp_mask));
    end
    if (rsp.status != exp.status) begin
      tb_error($sformatf(
               "SM %0d warp %0d op %s: status %s, expected %s",
               sm,
               warp,
               exp.op.name(),
               rsp.status.name(),
               exp.status.name()
               ));
    end
    for (int l = 0; l < Lanes; l++) begin
      logic [31:0] seen = rsp.data[32*l+:32];
      if (rsp.lane_status[l] != exp.lane_status[l]) begin
        tb_error($sformatf(
                 "%s: status %s, expected %s",
                 lane_name(
                     sm, exp, l
                 ),
                 rsp.lane_status[l].name(),
                 exp.lane_status[l].name()
                 ));
        continue;
      end
      if (exp.shared[l] && exp.lane_status[l] == StOk && exp.op == OpLoad) begin
        int unsigned word = exp.offset[l] / 4 + beat;
        if (!shared_read_ok(exp.phys[l], word, seen)) begin
          tb_error($sformatf(
                   "%s beat %0d: %h was never written to SM %0d word %0d (found:%s)",
                   lane_name(
                       sm, exp, l
                   ),
                   beat,
                   seen,
                   exp.phys[l],
                   word,
                   shared_origin(
                       seen
                   )
                   ));
          if (verbose) begin
            foreach (shared_seen[word_key(exp.phys[l], word)][i]) begin
                $display("    write %0d: %h", i, shared_seen[word_key(exp.phys[l], word)][i]);
                end
          end
        end
      end else if (exp.shared[l] && exp.lane_status[l] == StOk) begin
        // Old values of atomics on unordered words are checked by their test
      end else if (seen != exp.data[beat][l]) begin
        tb_error($sformatf(
                 "%s beat %0d: data %h, expected %h",
                 lane_name(
                     sm, exp, l
                 ),
                 beat,
                 seen,
                 exp.data[beat][l]
                 ));
      end
    end
    wseen[sm][warp].status = rsp.status;
    wseen[sm][warp].lane_status = rsp.lane_status;
    wseen[sm][warp].data[beat] = rsp.data;
    if (beat == int'(exp.beats) - 1) begin
      longint unsigned latency = cycle - wissue_cycle[sm][warp];
      wpending[sm][warp] = 1'b0;
      completions[sm]++;
      if (exp.op == OpLoad) begin
        for (int l = 0; l < Lanes; l++) begin
          if (exp.active[l] && exp.lane_status[l] == StOk) begin
            load_words[sm] += exp.beats;
            load_words_from[exp.phys[l]] += exp.beats;
          end
        end
      end
      latency_count++;
      if (latency > latency_max) latency_max = latency;
      if (latency < latency_min) latency_min = latency;
    end else begin
      wnext_beat[sm][warp] = beat + 1;
    end
  endfunction

  // Check one local response against the model
  function automatic void check_lrsp(int unsigned sm, lmem_rsp_t rsp);
    lexp_t exp;
    if (lexp_q[sm].size() == 0) begin
      tb_error($sformatf("SM %0d: local response with nothing outstanding", sm));
      return;
    end
    exp = lexp_q[sm].pop_front();
    if (lmem_capture) lmem_seen[sm].push_back(rsp);
    if (rsp.range_err != exp.rsp.range_err) begin
      tb_error($sformatf(
               "SM %0d local: range_err %h, expected %h", sm, rsp.range_err, exp.rsp.range_err));
    end
    if (rsp.poison != exp.rsp.poison) begin
      tb_error($sformatf("SM %0d local: poison %h, expected %h", sm, rsp.poison, exp.rsp.poison));
    end
    for (int l = 0; l < Lanes; l++) begin
      bit ok;
      if (exp.shared[l] && !exp.rsp.poison[l]) begin
        ok = final_check ? shared_final_ok(sm, exp.word[l], rsp.data[l]) :
            shared_read_ok(sm, exp.word[l], rsp.data[l]);
      end else begin
        ok = rsp.data[l] == exp.rsp.data[l];
      end
      if (!ok) begin
        tb_error($sformatf(
                 "SM %0d local %s lane %0d word %0d: data %h, expected %h",
                 sm,
                 exp.write ? "write" : "read",
                 l,
                 exp.word[l],
                 rsp.data[l],
                 exp.rsp.data[l]
                 ));
      end
    end
  endfunction

endpackage
