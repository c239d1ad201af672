# Imst-DSM

Imst-DSM is a distributed shared-memory fabric for a GPU processing cluster of up to 16 SMs. Every SM's banked shared memory can be loaded, stored and atomically updated by any other SM of its thread-block cluster. Each SM is served by one node. Two single-hop crossbars join the nodes, one for requests and one for responses, and a control unit on APB holds the cluster maps, launches clusters and keeps the error log. The block runs on one clock (533 MHz on ASAP7) with one active-low asynchronous reset.

```
            warp issue / response        local memory port
                 |      ^                     |     ^
   SM n  .-------v------+---------------------v-----+--------.
         |  imd_req_agent  -- own-rank flits -->  imd_target  |   imd_node
         |  (coalesce,                         (banks, SECDED,|   x CLUSTER_SMS
         |   trackers,                          imd_atomic)   |
         |   reassembly)                                      |
         '----+-------^------------------------^-------+-------'
              |       |                        |       |
      requests|       |responses       requests|       |responses
              v       |                        |       v
         .-------------------------.     .-------------------------.
         | imd_router (requests)   |     | imd_router (responses)  |
         | ordered + bulk channels |     | one channel             |
         '-------------------------'     '-------------------------'

         imd_ctrl: APB4 registers, cluster maps, launch, error log, watchdog, interrupt
         imd_cbar: cluster barrier        imd_exit: block exit and teardown
```

## Features

Built and tested in this release:

- Remote loads and stores of 1, 2, 4, 8 and 16 bytes per lane, coalesced into 32-byte sector flits, with lane-order reassembly and per-lane status.
- Integer atomics on 32 and 64 bits (add, signed and unsigned min and max, and, or, xor, exchange, CAS), FP32 add, min and max, and FP16x2 and BF16x2 adds with round-to-nearest-even, in a four-stage pipeline with same-address forwarding.
- Own-rank accesses through the local queue in program order with the local port.
- The request network with ordered and bulk channels and the response network, both credit-based crossbars with an age-based separable allocator and an output speedup of two.
- Per-bank arbitration with partial grants, conflict replay, pair grants for 64-bit values and a work-conserving remote share of all bank cycles.
- SECDED per 32-bit word with correction, scrubbing, poison and one-shot error injection.
- Cluster maps, launch with refusals, cluster isolation, the error log with exact counts and the interrupt over APB4.
- The cluster barrier's combining tree for clusters of 1 to 16 SMs side by side, releasing every member 2 cycles after the last arrival.
- Block exit and teardown: the wait for a quiet node, the hold of new requests toward the exiting SM, the drain of requests already sent, and relaunch.
- The watchdog over trackers, copies, fences, exits and parked waits, with its own limit for waits.
- The target's half of bulk copies: bulk-channel writes and one in-order acknowledgment per copy.

Not built yet (the ports are present at their final width; see the known issues):

- Fences and the scope unit with its L1 drain and invalidate handshakes.
- The transaction-barrier engine, the bulk engine and the multicast replicator.
- The node's side of the cluster barrier (warp arrivals and parked waits) and the node signals that block exit and the watchdog read.

## Configuration

| Variable | Range | Default |
|---|---|---|
| `CLUSTER_SMS` | 2 to 16 | 16 |
| `SMEM_KIB` | 64 to 256 | 256 |
| `BANKS` | 16 or 32 | 32 |
| `TRACKERS` | 32 to 128 | 64 |
| `FEATURES` | any of `-MCAST,-FPAMO,-ECC` | all features |

The variables select the build of `imd_pkg::CfgDefault` through defines. For example:

    make test CLUSTER_SMS=4 SMEM_KIB=64
    make test FEATURES=-MCAST,-FPAMO,-ECC

Without a configuration variable, `make test` runs the unit tests and the top-level matrix (16 SMs with 256 KiB, 4 SMs with 64 KiB, 7 SMs with 96 KiB and 16 banks and 32 trackers, 2 SMs with 128 KiB and 128 trackers, and 8 SMs without multicast, FP atomics and ECC).

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, GNU make, g++ and Python 3. The CI test command is:

    make ci  # CI test command

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped builds (default, 4 SMs with 64 KiB, no features, 7 SMs with 16 banks), waivers in `rtl/lint.vlt` |
| `make elab` | Yosys reads the default and 4-SM builds and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | unit testbenches (router, target with atomic pipeline, arithmetic and SECDED, control) and the top-level tests |
| `make mutants` | the deliberate one-line RTL faults of `dv/mutants/mutants.tsv`, each run against its test on a copy of the RTL |
| `make model` | the two Murphi protocol models (outside CI; installs rumur) |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, file list `imd.f` and one `.f` per shipped build |
| `dv/` | reference model, top-level testbench, unit testbenches, test cases, mutant table |
| `model/` | Murphi protocol models |
| `doc/` | specification (`interface.rst`), design review, unit documents, verification plan |
| `sw/` | C register header |
| `scripts/` | mutant drawing and running |

## Results

Figures from the runs named in the last column. The top-level figures are measured at the ports by `make test-top` (part of `make test`), the router and target figures in those units alone.

| Measurement | Target | Measured | Make target |
|---|---|---|---|
| Uncontended `dsm.ld` of 128 B, command beat to last lane | 30 cycles at 2, 8 and 16 SMs | 23 cycles at 2, 4, 7, 8 and 16 SMs | `make test-top` |
| All-to-all random 128 B stores at 16 SMs, local traffic on half the bank cycles, worst SM | 75% of 32 B/cycle | 72.1% (mean 76.4%), missed | `make test-top` |
| Permutation stores at 16 SMs | 90% | 100% | `make test-top` |
| Remote share under saturating local traffic, 1,000-cycle windows, share 4/16 | 8,000 words per window at 32 banks | 8,000 | `make test-top` |
| Same, share 2/16 | 4,000 words per window | 4,064 | `make test-top` |
| Remote share in the target alone, lowest window, 32 banks, share 4/16 | 25% of bank cycles | 25.0% | `make test-target` |
| Router alone, 16 ports, 2 channels, uniform destinations in four-flit bursts | 0.75 flit per cycle per input | 0.780 | `make test-router` |
| Router alone, 16 ports, permutation | 0.90 | 1.000 | `make test-router` |
| `cbar` with 16 SMs arriving together, arrive accepted to release beat | 20 cycles | not measured (the scope unit is not built) | none |
| Cluster barrier alone, last arrival to release of every member, 16 SMs | part of the 12-cycle budget | 2 cycles | `make test-cbar` |
| Message protocol model, 3 SMs and 2 addresses | no error | 569,179 states, no error | `make model` |
| Atomic pipeline model | no error | 1,115,287 states, no error | `make model` |

The ASAP7 figures (`make synth`, `make pnr`) have not been produced, see the known issues.

## Known issues

Each line is a failing test, a missed target or a feature not yet built. Failing tests stay in the suite and are named in `dv/known_failures.txt`, so CI reports them without failing.

- `alltoall` (`make test-top`, 16 SMs): the worst SM delivers 72.1% of 32 B/cycle against the 75% target, with a mean of 76.4%. The router alone reaches 78%, so the loss is at the target queues and the injection side. The architecture's next step, a lookahead of one entry on different words at the ordered queue's head, is not built.
- Not built: the scope unit (fences at block, cluster and device scope, acknowledgment counting, the L1 drain and invalidate handshakes). Fence instructions complete with `StUnsupported` and the L1 requests are never raised.
- Not built: the transaction-barrier engine. `txbar.wait` completes with `StUnsupported`, barrier-update flits are answered with `StUnsupported`, and a store with `txbar_en` writes its data and is acknowledged with `StUnsupported`.
- Not built: the bulk engine and the multicast replicator. Bulk instructions complete with `StUnsupported`. The target's half (bulk-channel writes and the in-order per-copy acknowledgment) is built and tested in `make test-target`.
- Not built: the node's side of the cluster barrier. `cbar` instructions complete with `StUnsupported`, no node sends an arrival, and the 20-cycle target is not measured at the ports.
- Block exit runs on stand-in node signals until the scope and bulk units are built. A node counts as quiet when its request agent is idle, and while the agent has anything in flight it counts as busy toward every SM. An exit is therefore correct but can wait for unrelated traffic of other SMs to pause, and the source hold is not yet applied.
- The watchdog sees only exits until the nodes report their trackers, copies, fences and parked waits.
- Not built: `make synth`, `make pnr` and the `syn/` folder. No timing at 533 MHz has been measured. Gate-level estimates made while designing put the router's allocation stage at 51 two-input gate levels and the SECDED correction plus floating-point alignment at about 1.5 ns, both of which need checking in the flow.
- Not built: the `coverage` and `formal` CI targets, which follow once every unit runs at the top level.
- Mutants: the shares of the router, the arithmetic, the control unit, the target agent and the request agent are drawn (14 rows). The units not built yet get theirs when their tests first pass. Two rows are waived as equivalent, with the reason in the table. Three survivors are listed in `dv/known_failures.txt` and still need a test or an equivalence proof. M07 breaks the reset of the injected-write report, which only the scope unit will read. M09 swaps the order of the two symmetric staging buffers after reset. M14 changes the default of the bulk queue's push entry. M10, M11 and M12 had no clean run before this release, so `make mutants` gives their outcome.
- `ERR_COUNT` and `CE_COUNT` are exact in the log, but the target does not yet name the corrected errors among the further errors of a cycle and saturates their count at 15, so at the top level `CE_COUNT` misses corrected errors behind another report of the same target and cycle, and both counts miss errors past 16 in one target cycle.
- The request router's output buffers hold 28 flits per output, about 163 kbit of flops at 16 ports, which the 75% burst target needed. A RAM cannot replace them because two flits can land in one cycle.
