=============
Design review
=============

Before design work started, the architecture was reviewed by engineers
who had no part in writing it and who saw only the requirements and the
architecture. They worked concrete cases through it step by step and
reported only faults they could show. Each fault is listed below with its
failing case, its severity, the fix the architecture now carries and the
test or run that covers it. Rows 18 to 22 come from a second review of
the fixed plan.

In the last column, top-level tests are named as in the test list of
``make test-top``, target tests as ``make test-target`` prints them, and
control cases by the part of ``make test-ctrl`` that runs them. A
protocol-model entry names the model and the rule of ``make model`` that
the row depends on. The model checks the design with the rule in force
and shows the failure with it turned off.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 29 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A store to rank 3 is delayed while epoch 0 is current. A
       block-scope release moves to epoch 1 and completes at once on the
       idle own rank. A cluster-scope release then moves back into epoch
       0, finds the epoch-1 counters at zero and completes, so a flag
       store overtakes the delayed data.
     - High
     - A release enters an epoch only when every counter of that epoch is
       zero, and completes when the epoch it left has drained for its
       scope.
     - ``fence_epoch`` (the row's sequence), ``scope_release``, ``order_mp``,
       ``order_sb``, ``order_iriw``. ``make model``: message model, release
       epoch rule
   * - 2
     - A local-port store to D waits behind bank conflicts in the local
       queue. ``cbar.arrive.release`` completes because no DSM counter
       is busy, and a peer's ``dsm.ld`` of D after the barrier wins the
       bank and reads the old value.
     - High
     - Local-port writes count against the own rank in the current epoch
       until they are performed, so a release covers them.
     - ``fence_local_cbar`` (the row's sequence), ``order_cbar``. ``make
       model``: message model, rule that local-port and own-rank writes
       count against the own rank
   * - 3
     - A ``dsm.st`` to the own rank crosses the network while a later
       local load of the same word reaches the bank first. In the same
       way a barrier initialized by a local store is overwritten after a
       faster own-rank ``txbar.expect``, and the wait hangs.
     - High
     - Own-rank flits bypass the network and enter the local queue. The
       local port waits from the cycle after a command beat with own-rank
       lanes is accepted, also while it waits in the agent's skid
       register, until its last flit is in the local queue. An own-rank
       flit enters only behind every request the local port merge holds.
       The SM presents each warp's requests across both ports in program
       order, and bulk source reads also pass through the local queue.
     - ``local_order``, ``own_order``, ``target_local_queue_order``,
       ``target_pipe_same_address_hold``, ``txbar_own_expect`` (local store
       then own-rank expect, and local store then a copy reading it). ``make model``: message
       model, bulk reads through the local queue
   * - 4
     - A 64-bit CAS on four lanes of one sector needs 64 bytes of compare
       and swap values, which do not fit a 32-byte flit.
     - Medium
     - A CAS flit covers one 16-byte half-sector, with the compare values
       in the low 16 bytes of the payload and the swap values in the high
       16.
     - ``atomics`` (CAS over whole sectors, 32 and 64 bits, own and remote
       rank), ``target_atomics``
   * - 5
     - A bulk copy to rank 1 is followed by a cluster release and a flag
       store. The peer sees the flag, acquires and reads rank 1 while the
       copy is still in flight, although a release must wait for every
       earlier remote write.
     - Medium
     - A copy counts once per destination and epoch until that
       destination acknowledges it.
     - ``fence_bulk`` (the row's sequence). ``make model``: message model,
       bulk copies counted per destination
   * - 6
     - 32 lanes of ``atom.add`` hit one word that has a double-bit error.
       Lane 0 returns poison, but lane 1 takes the forwarded value made
       from bad data and writes it back with good ECC, which hides the
       corruption.
     - High
     - Poison travels with a forwarded value. An operation that consumes
       poison returns poison and writes nothing, so the word stays
       uncorrectable.
     - ``ecc``, ``target_ecc_scrub_poison``, ``target_pipe_poison_forward``,
       ``target_pipe_poison_per_word``. ``make model``: pipeline model,
       poison rule
   * - 7
     - A barrier word takes a double-bit error while a warp is parked on
       it. Every posted decrement fails without a trace, the phase never
       flips, and the waiter and the block's exit hang.
     - High
     - An uncorrectable error on a barrier wakes every warp parked on it
       with poison and is logged. Parked waits have their own watchdog
       limit.
     - ``txbar_poison`` (parked waits woken with poison and the error
       logged). ``make model``: message model, poison wake rule, and
       pipeline model, barrier mix. ``make test-ctrl`` (watchdog, parked
       waits under their own limit)
   * - 8
     - A multicast copy goes to ranks 4 and 5, and rank 5 exits with half
       a packet landed. The remaining flits fail one by one, and the
       source completes the copy too early or never.
     - High
     - Bulk flits get no responses of their own. Each destination sends
       one acknowledgment per copy when its last flit lands, carrying the
       first failing status kept per source and copy.
     - ``exit_mcast`` (a destination exits during a multicast copy),
       ``target_bulk_ack_order``. ``make model``: message model, bulk
       acknowledgment and exit rules
   * - 9
     - With 64 KiB per SM, a store to offset 0x18000 loses its high
       address bits and overwrites the tile at 0x8000.
     - Medium
     - Out-of-range and misaligned accesses get their own lane statuses,
       checked at the request agent and the bulk engine and again at the
       target, which then writes nothing.
     - ``errors`` in every configuration, including 64 and 96 KiB
       (lanes and barrier offsets), ``copy_args`` (bulk ranges),
       ``target_refusals``
   * - 10
     - A corrected error occupies the only full error record, so the
       address of a later uncorrectable error is lost. Corrected data is
       never written back to memory.
     - Medium
     - An uncorrectable error replaces a held corrected record. A
       corrected word is scrubbed by writing it back.
     - ``ecc``, ``make test-ctrl`` (error log), ``target_ecc_scrub_poison``,
       ``target_pipe_scrub_after_load``
   * - 11
     - A new cluster id is launched onto an SM that still runs another
       cluster's block, overwrites its rank map and breaks isolation.
     - Medium
     - A launch onto any live SM is refused and logged.
     - ``launch``, ``make test-ctrl`` (launch and refusals)
   * - 12
     - Local warps use all 32 banks every other cycle. Fixed
       remote-priority cycles can fall where local is idle, so remote
       gets 0.50 to 0.82 flit per cycle, short of the 75% and 90%
       targets.
     - High
     - A work-conserving share with a deficit counter (its charging rule
       is corrected by row 22). Local lanes displaced by remote join the
       next wave. A lookahead of one entry on different words follows if
       measurement still falls short.
     - ``alltoall`` (worst SM 75.6% at 16 SMs), ``permutation``, ``share``,
       ``target_remote_share``
   * - 13
     - One acknowledgment per packet and destination makes a 64 KiB
       multicast to 15 ranks send 7,680 acknowledgments to one response
       port. The copy runs at 27% of link rate and stalls that SM's load
       responses.
     - Medium
     - One acknowledgment per copy and destination (row 8).
     - ``copy_bandwidth`` and ``bulk_rate`` (one acknowledgment per copy and
       destination, multicast near link rate)
   * - 14
     - Every bulk flit with a barrier offset becomes a 64-bit
       read-modify-write with write-back priority on the barrier's banks,
       which slows data flits on those banks to about 57% of link rate.
     - Medium
     - The barrier engine combines consecutive byte counts for one
       barrier into one update, at least one per 128-byte packet. The
       bulk head hands the update to a register and goes on, and the
       copy's acknowledgment waits for the update's write-back.
     - ``copy_bandwidth`` measures a copy counted into a barrier on the
       data's banks at 99% of the uncounted copy at 4 SMs, and
       ``txbar_bulk_rate`` checks 90% at the target alone. With 16 banks
       the copy reaches 80%, which is a known issue
   * - 15
     - An FP32 add needs about 3.4 ns of logic. The execute stage gives
       about 1.7 ns, and execute with write-back about 2.9 ns.
     - Medium
     - The FP add spans the correction, execute and write-back stages
       with a stated budget per stage. A dependent operation on the same
       word waits for the final result.
     - Not covered: ``make synth`` did not finish for the target and
       atomic unit. The same-word wait is covered under row 17
   * - 16
     - Each parked ``cbar.wait`` completes with a beat of its own. With 16
       warps per block the last release leaves after 27 cycles, above
       the 20-cycle target.
     - Medium
     - One release beat carries a mask of every warp it releases, and
       barrier wakes do the same.
     - ``cbar_latency`` (13 cycles from the last arrive to the release beat
       with 16 warps per block at 16 SMs), ``cbar_mask``, ``make test-cbar``
   * - 17
     - With the FP add split over stages, an integer ``exch`` or ``cas``
       right behind an FP add on the same word forwards an unfinished
       value.
     - Medium
     - The same-word interlock covers every operation that depends on an
       FP result that is not yet final (row 15).
     - ``target_pipe_fp_then_int``, ``target_pipe_held_operand``,
       ``target_forwarding``. ``make model``: pipeline model, FP hold
       rule
   * - 18
     - The last flit of a bulk copy is written while an earlier flit of
       the same copy still replays a bank conflict. The acknowledgment
       leaves, the source's release passes, and a peer reads stale data
       in the earlier flit's words.
     - High
     - The target sends a copy's acknowledgment only after every earlier
       bulk flit from that source has written all its words.
     - ``copy_ack_order``, ``target_msg_bulk_ack_order``,
       ``target_bulk_ack_order``. ``make model``: message model, in-order
       bulk retirement rule
   * - 19
     - A load corrects a single-bit error in a word and keeps the
       corrected value for the write-back. A store from another source to
       that word is performed first, and the scrub then writes the old
       value over it.
     - High
     - The scrub reads the word again in the atomic pipeline under the
       same-address hold, writes only if its own read needed correction,
       and never writes a value captured earlier. A scrub that finds the
       queue full is dropped, and the next read corrects and reports the
       word again.
     - ``ecc`` (scrub against a newer store and against the owner's local
       write), ``target_scrub_vs_store``, ``target_pipe_scrub_after_load``.
       ``make model``: pipeline model, scrub rule
   * - 20
     - A remote 64-bit store is granted the bank of its low word while
       the write-back takes the bank of its high word. An own-rank 64-bit
       add reads both words in between and sees the new low half with the
       old high half.
     - High
     - The two banks of an aligned 8-byte pair are granted together or
       not at all whenever one flit or atomic accesses both words.
       Local-port lanes are 32-bit accesses and are granted per word.
     - ``conflicts``, ``target_pair_atomicity``, ``target_pipe_pair_grant``.
       ``make model``: pipeline model, pair-grant rule
   * - 21
     - A block exits as soon as its node and target are idle, while a
       peer's CAS is still in the request network and a multicast copy
       has landed half its packets. These inbound accesses, sent before
       the exit, then fail, although a block may not exit while inbound
       accesses to its memory are unserved.
     - High
     - Once the node is quiet, every source holds new requests and copies
       not yet begun toward that SM. Requests already sent and copies
       already begun are served. The target becomes exited only when no
       source has anything outstanding toward it and its ingress queues
       are empty, and the held requests then fail with the exited status.
     - ``exit_cas``, ``exit_access``, ``exit_writes``, ``exit_relaunch``,
       ``exit_reset``, ``make test-ctrl`` (exit harnesses). ``make model``:
       message model, exit rule
   * - 22
     - The deficit is charged only on contended bank cycles. A remote
       flit needs 8 banks while local traffic wants all 32, so contention
       covers only remote's 8 banks. At a share of 4/16 remote gets 2 of
       them per cycle, one flit every four cycles, although a quarter of
       all bank cycles would carry a flit every cycle.
     - High
     - While remote requests wait, all bank cycles of the cycle count
       toward the total, and remote wins contended banks while its
       granted bank cycles are below its share of that total. A bank that
       only one side wants still goes to it.
     - ``share``, ``target_remote_share``

Bank pipeline and unit boundaries
=================================

The split of the target's bank path into registered offer, grant and bank
stages with a five-stage atomic pipeline, and the timing budget at every unit
boundary, were reviewed in the same way before the RTL was changed, by a
reviewer who saw only the requirements and the revised architecture. The
faults found are listed below with the fix the architecture now carries and
the test or run that covers each. The rows continue the numbering of the
table above. ``make model`` shows rows 23 to 25 on faulty copies of the
pipeline model (faults ``hold_no_offer``, ``scrub_captured`` and
``reserve_from_execute``). The mutants named in the last column are
one-line faults that take a fix out of a copy of the RTL, and ``make
mutants`` runs each against the row's test.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 29 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 23
     - A remote CAS on word w is granted in cycle T. In the same cycle a
       local store to w is offered from the warp head's own registers,
       which cannot see that grant. The store is granted in T+1 and
       written in T+2, and the CAS then compares against the value it
       read before the store and writes over it.
     - High
     - The same-address hold is decided from registers only. A plain
       access waits while its word is in an operation source's offer
       register, in a bank port register as an operation's read, or in
       any stage of the atomic pipeline before its write-back reaches the
       bank.
     - ``target_pipe_cas_local_store`` (the CAS and the store presented
       at their ports 2 cycles apart either way and in the same cycle,
       with compares that match the old value, the stored value or
       neither, full and partial stores). It fails on mutant M34, whose
       hold ignores the offer registers, and on M48, whose warp head
       does not hold for an operation reading its banks
   * - 24
     - A load corrects a single-bit error in w and queues a scrub holding
       the old data. The next ordered store to w is granted and written,
       and the scrub then writes the old value over it.
     - High
     - A scrub stays an operation of the atomic pipeline. It reads the
       word again, corrects it and writes it back under the same hold and
       forwarding as every other operation.
     - ``target_pipe_correct_then_store`` (the load and the store on the
       ordered queue, as own-rank flits, on the local port and across
       the local queue, 0 to 2 cycles apart, then reads of w on every
       path). It fails on mutant M44, whose scrub takes no bank read and
       writes back the word that the load left at the bank output
   * - 25
     - The write-back register sits after rounding and encoding, but the
       arbiter reserves the write-back bank from the execute stage, one
       cycle early. A plain write granted for the real write-back cycle
       drives the same macro, and one of the two writes is lost.
     - Medium
     - The atomic pipeline has five stages, and its write-back register
       drives the macro. The arbiter reserves the next cycle's write-back
       banks from the round-and-encode register, and the hold and
       forwarding cover the extra stage.
     - ``target_pipe_atomic_then_writes`` (integer and floating-point
       functions, 32 and 64 bits, from the ordered queue and as own-rank
       flits, followed by plain writes on the bank of w in every cycle,
       and a write to w itself 1 to 8 cycles later). It fails on mutant
       M43, whose arbiter reserves the write-back banks of the execute
       stage, and on M37, which takes the write flag of the execute stage
   * - 26
     - Two heads read a registered free-slot count of 1 in the same
       cycle. Both reserve, and two responses arrive for one slot.
     - Medium
     - Each head reserves from its own pool (ordered queue, own-rank
       flits, copy acknowledgments, local port). The pool's count is its
       own register and drops in the cycle of the reservation.
     - ``target_pipe_pools_full`` (every pool two below, one below and
       at its size with ``rsp_ready_i`` and ``lmem_rsp_ready_i`` low and
       a request on every head, then backpressure lifted at once or at
       random, and then each pool at its size while the others have room
       and each one below its size while the others are full, with a
       store offered on every head in the same cycle and the banks
       checked for exactly the stores whose own pool had room). It fails
       on mutant M40, whose pools compute their room from the count
       before the cycle's reservation, and on M45, whose flit heads all
       count the ordered pool's freed slots as their own
   * - 27
     - Outputs arrive within 20% of the period and inputs may use the
       other 80%, so a crossing between two units leaves nothing for the
       wires and clock skew between them. Each unit meets timing alone
       while the block fails.
     - Medium
     - ``syn/imd.sdc`` sets an output maximum delay of 80% and an input
       maximum delay of 30% of the period on every port, which leaves a
       tenth of the period for the wires and skew of a crossing. The
       ports of the target's bank grant loop get a split of their own
       with the same tenth at each of its two crossings.
     - ``make synth`` of every unit with this SDC, and
       ``make timing-block`` on the stitched 4-SM netlist (run on an
       earlier RTL)
