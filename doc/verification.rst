Verification
============

The block is verified against one transaction-level reference model, written from the interface document and the specification without reference to the RTL. The hardest units also have testbenches of their own, with expected values from models in those testbenches. Protocol models, small-size proofs and planted faults check what simulation reaches least easily.

Make targets
------------

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Target
     - What it runs
     - In CI
   * - ``make lint``
     - Verilator ``-Wall`` and slang on every shipped build, with the waivers in ``rtl/lint/verilator.vlt``
     - yes
   * - ``make test``
     - The table builder's self-test, the generated test cases, then every unit and top-level test in ``dv/unit/*/test.list`` and ``dv/top/test.list``
     - yes
   * - ``make elab``
     - The synthesis tool's lint on every shipped build: no latch, combinational loop, undriven or multiply driven net
     - yes
   * - ``make model``
     - The Murphi models in ``model/``, each within five minutes
     - no
   * - ``make formal-ci``
     - The SymbiYosys proofs and covers in ``formal/`` that fit the CI budget, each under a timeout
     - yes
   * - ``make formal``
     - Every SymbiYosys proof and cover in ``formal/``
     - no
   * - ``make mutants``
     - Every row of ``dv/mutants/mutants.tsv`` against its test
     - no
   * - ``make coverage``
     - Line, branch and cover-point coverage of the RTL in Verilator, over the tests of ``dv/coverage/tests.list``
     - yes
   * - ``make gate``
     - The equivalence check of each part of the reduced build's netlist against its RTL, the top's glue included, and the top-level tests of ``GATE_TESTS`` on the netlist from unknown values
     - no

A test passes when the simulator exits with 0 and the test prints ``TEST PASSED``. A failed assertion, an ``$error``, a ``TEST FAILED`` line, a missing ``TEST PASSED`` line or a time-out fails it. The runner also stops a test whose log passes 256 MB and keeps the first 16 MB of it, because a deliberate test bug once made a monitor print on every cycle until the log reached 16 GB. Such a stop counts as a kill of a mutant only when the log holds a failure, and is treated like a time-out otherwise. Tests listed in ``dv/known_failing.list`` still run, and their failures are reported without failing the run.

``make ci`` runs every target marked for CI above. It makes the test cases first, and then runs three phases: lint, elaboration, ``make formal-ci`` and ``make coverage-ci`` side by side, with the coverage builds and runs on six cores, then the tests six at a time (``CI_J``) with 1,800 seconds each (``CI_TEST_TIMEOUT``), then the mutants. The tests run apart because each simulator run takes about 1.3 cores, and an earlier CI that ran everything side by side put 18 processes on the 8 cores, slowed every run several times and timed out five long tests. The mutants of ``make mutants-ci`` follow the tests and take each test's result without a fault from that run instead of simulating it again. ``dv/run_tests.py`` starts the longest test of every build first and alone, with a cache folder of its own (``build/simcache/first/``), and then the others longest first. Each of its run slots has its own cache folder, which the runner fills from the first run's folder before the slot's first test of that build and removes at the end, so a build is compiled once and no two runs share a cache folder. A free slot takes a test of the build it already holds when one is among the next tests in line. It takes the order from the CPU times in ``dv/test_times.tsv``, and a test without a time there starts first. It writes the CPU time of every test it runs to ``build/test/times.tsv``, which is copied to ``dv/test_times.tsv`` after a whole run of ``make test``. Until that file is committed, the tests start in the order of their lists. In ``make ci`` the test runner also removes a build's cache once its last test has ended (``TEST_DROP_CACHE=1``), because an image and its link file take up to 850 MB on disk for ``tb_cluster`` alone, and the caches of all 30 builds and the slots' copies would otherwise stay on disk until the run ends. ``.ci/run`` checks the tools, calls ``make ci`` and ends with the closing line of every part and the run's wall and CPU time.

``.ci/run`` passed in 1,385 seconds, within the half-hour aim, from a fresh clone with an empty ``HOME`` on the 8-core machine with no other jobs on it. ``make coverage-ci`` gave 97.5% of the lines, 94.7% of the branches and all 9 cover points in 488 seconds. ``make test`` ran its 245 tests in 717 seconds with 5,610 seconds of CPU (242 passed, and the 3 listed tests failed as listed), and ``make mutants-ci`` killed 27 rows, with 5 equivalent and 2 waived. Another run of the same tree took about three times as long, with about four times the CPU time in its tests.

The CPU time of a test depends on the state of the simulator's cache. Beside the compiled image of each build, the simulator keeps a link file of the parts that runs compiled further while they ran, and it rewrites both files in place on every run. How much a run links is decided while it runs, so it changes from run to run on a busy machine, and every later run of that build starts from what the last run left. Under heavy load a run can also drop the link and write a slow mark. These runs of ``make test ONLY=cluster_errors``, one at a time on one cache beside other jobs, show the spread:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Runs
     - Load on 8 cores
     - CPU time of each
   * - First and second run of a new cache
     - about 13
     - 30.6 and 25.5 s, link file 384 MB, then 502 MB
   * - Next four runs
     - about 13
     - 6.7, 5.4, 5.5 and 5.0 s
   * - First run of a second new cache
     - about 13
     - 18.9 s, link file 86 MB
   * - Later runs, after two tests of the build ran at once
     - 13 to 18
     - 17.0, 17.0 and 19.5 s, link file 264 MB
   * - Second run of a new cache, the simulator called alone
     - about 19
     - 39.3 s, the link dropped and a slow mark written, against 25.6 s for the first run

The same test thus took 5.0 or 17 to 30 seconds of CPU on the same tree, and the fourfold spread between the two CI runs is most likely of that kind. Their tests ran six at a time, each run of about 1.3 cores, so the first runs of each build met a full machine, and parallel runs of one build could write over each other's link. The simulator's own statistics counted no restart after an internal fault in the five runs that printed them, and the coverage builds no longer run beside the tests. The test runner now gives every run slot a cache folder of its own, so no two runs write one cache file, and the slow mark is removed before each run, so the next run links again. A build whose first run linked little can still run slowly for the whole of ``make test``, because its slots copy that first run's link.

The last ``.ci/run``, on a fresh clone of the tree with run slots and the M46 proof, was stopped before its end. It ran at a load of 16 to 44 from other jobs on the 8 cores. Lint, elaboration, the 14 CI proofs and ``make coverage-ci`` (97.5% of the lines, 94.7% of the branches and all 9 cover points, 2,335 seconds) passed in about 44 minutes. The run was stopped 8 minutes into the tests, after 5 passed, because the shared disk was running short and its simulator cache had reached 5.5 GB. That run still kept every build's cache to the end, which ``TEST_DROP_CACHE`` now avoids. Its five tests, each the first run of its build with the compile, took 115 to 199 seconds of CPU (``cluster_mshr_full`` 199 seconds), against 224 to 439 seconds in ``dv/test_times.tsv``. ``make mutants-ci`` did not run, and so the half-hour aim was not measured on the present tree.

Top-level testbench
-------------------

One environment serves both variants. ``dv/top/tb_top.sv`` instantiates ``txd_inline_top`` and ``dv/lookaside/tb_lookaside.sv`` instantiates ``txd_lookaside_top``, each with one cluster. The lookaside top switches the environment to its variant before the test starts, and every test then runs unchanged on either top. Each folder has its own ``files.f`` and ``test.list``, and the test runner reads both lists. Lookaside tests are named ``la_*``.

The environment is built from plain SystemVerilog classes:

* An AXI4 DRAM slave with programmable latency (200 cycles by default), bandwidth, random stalls on every channel, out-of-order read returns across IDs and error responses by address range. It also checks the master's protocol.
* On the inline top, a stream driver with random TVALID gaps, monitors on the packet and event outputs with random TREADY backpressure.
* On the lookaside top, a host agent in place of the stream agents (see below).
* An AXI4-Lite driver, shared by the test and the host agent, which take turns on it.
* The reference model, ``txd_ref_model`` in ``dv/top/txd_ref_pkg.sv``. It walks the same tables in the DRAM model byte by byte for every flow and group, and gives the expected events in merged order, the expected verdicts and released packets, the expected counters and the expected saved states.
* A scoreboard that checks every event, every released byte and TUSER field, and per-flow order, and at the end that nothing is missing or extra. A watchdog fails a test that stops making progress.

Test inputs are generated by make. ``dv/tests/dfa_build.py`` builds the DFA tables of each case in ``dv/tests/cases/`` from a regex subset (literals, classes, dot, star, plus, option and alternation) into the DRAM formats, and writes the register writes, the traffic and the match end offsets that Python's ``re`` module finds independently. Every test compares the reference model with those offsets, and ``dv/unit/ref`` runs the model alone against every case.

Lookaside host agent
~~~~~~~~~~~~~~~~~~~~

The host agent plays the host of the lookaside variant. It has three parts:

* A host memory model on a second instance of the AXI4 slave model, extended for the DMA master. It takes INCR bursts, returns reads in order within an ID and interleaves the beats of different IDs, applies a write when its response is sent, and has the same latency, bandwidth, stall and error knobs as the DRAM model. It checks the DMA rules of the interface document: aligned 64-byte beats, at most 4 beats, no burst across a 256-byte boundary, the IDs and their outstanding limits, and one 32-byte record per write.
* A submitter. It places each segment's payload in host memory, at a random byte alignment unless the test fixes it, writes the descriptor at SQ_TAIL and rings the doorbell after a random batch. It reads SQ_HEAD to find room, and restarts the fetch when RING_STATUS.sq_stopped is set.
* A completion monitor that reads records at CQ_HEAD while their phase is the expected one and returns entries through CQ_HEAD. A slow host is set by pauses between records and by the number of records per CQ_HEAD write. It checks that every record lands at the next entry with the right phase, never over a record that the host has not read, and never past the entries returned.

The scoreboard and the reference model are the same as on the inline top. A segment is handed to the reference model when its descriptor is posted, or at the first COMMIT for descriptors posted before it. An event record is checked as the inline event, and a segment record as the inline verdict, with the cookie, len_err and dma_err added. A descriptor with a payload read error is modelled as a malformed inline packet and one with a length error as a zero-length one, with CNT[15] and CNT[17] left as the interface document gives them. At rest, the ring counters are compared with the agent's own counts.

You can set the host through plusargs: ``+HOST_LATENCY``, ``+HOST_JITTER``, ``+HOST_STALL`` (percent on every channel), ``+SQ_LOG2``, ``+CQ_LOG2``, ``+HEAD_BATCH``, ``+UNALIGNED`` (percent of payloads at a random alignment), ``+IN_GAP`` (percent of doorbells followed by a pause) and ``+OUT_STALL`` (percent of records followed by a pause).

Lookaside tests
~~~~~~~~~~~~~~~

Every top-level test that applies to both variants runs on the lookaside top under the same name with ``la_`` in place of ``top_``, including the five corner cases, the design-review cases, the version, error, reset and counter tests. On the lookaside top, backpressure is a slow host that returns completion entries late, and the test checks that its completion ring of 16 entries fills. The inline tests of malformed and oversize packets have the lookaside tests of zero-length and oversize descriptors in their place. These tests run on the lookaside top only:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``la_ring_regs``
     - Ring register reset values, refused sizes, indexes and read-only writes, base bits that read as zero, setup registers refused while a descriptor is outstanding, and a second setup when idle
   * - ``la_ring_wrap``
     - Both rings of 16 entries wrap at least twice
   * - ``la_sq_full``
     - The host fills the submission ring and waits on SQ_HEAD
   * - ``la_cq_full``
     - A slow host holds the completion ring full, RING_STATUS.cq_full is seen, and no record is lost or overwritten
   * - ``la_doorbell_race``
     - One doorbell per descriptor, written while earlier descriptor reads are outstanding
   * - ``la_slow_host``
     - Host latency of 800 cycles with jitter, stalls on every channel and a quarter of the bandwidth
   * - ``la_unaligned``
     - Payloads at byte offsets 1, 31, 32 and 63 with lengths around the beat and burst boundaries
   * - ``la_zero_len_desc``
     - Zero-length descriptors with and without flow flags, a match across one, and no payload read
   * - ``la_oversize_desc``
     - Lengths above 65,535 complete with len_err, keep the flow's state and byte offset, and read no payload
   * - ``la_desc_err``
     - Two descriptor read errors stop the ring, and the host restarts it with nothing lost
   * - ``la_payload_err``
     - Payload read errors give dma_err, advance the byte offset and keep the group states
   * - ``la_record_err``
     - A failed event record write and a failed segment record write each use their entry. The host skips them on the first pass, where the entry is known to be stale, and then sets the ring up again
   * - ``la_ring_irq``
     - The completion interrupt by record count, by time, and with both triggers off
   * - ``la_pages_unscanned``
     - Segments with no groups, payload read errors and zero length among normal two-group segments. Segment records must keep coming, every page must be free after a last batch has scanned while the completion ring of 16 entries holds its records, and again at the end
   * - ``la_pages_thread_err``
     - Two-group segments whose second group ends on table read errors and table errors, with the same page checks, and with the scoreboard and counters against the reference model

``top_ring_window`` checks on the inline top that the ring register window is unmapped.

The interface has no register that reads the free page count, so the page tests read it through monitors bound to the ingress free-list ports (``dv/top/txd_page_alloc_mon.sv`` on the pages taken, ``dv/top/txd_page_free_mon.sv`` on the pages returned, in ``dv/lookaside/files_pages.f``). They fail on a page returned while it is free or taken while it is in use.

Gate-level runs
~~~~~~~~~~~~~~~

``make gate`` checks the netlist of the reduced build of ``syn/layout.f`` (one cluster of 8 lanes, a 128 KiB L2, 256 pages, 256 contexts and a pending-flow table of 512 entries), the netlist that ``make pnr-whole`` lays out as one design. ``make pnr`` lays out the same build unit by unit, and proves each routed unit equal to its RTL. Each unit of the top is synthesized alone, the cluster around its operand collector and transition pipeline, the L2 around its eight banks, and the top's glue around the units, and the netlists are joined in ``build/gate/txd_inline_top.v``. The bank takes its bank number as the parameter ``BANK``, which its parity injection match and error reports hold, so it is synthesized once for each number, as the parts ``txd_l2_bank_0`` to ``txd_l2_bank_7``, each with the 2-bit port index of the reduced build's three L2 requesters (``PORT_W=2``). The L2 is synthesized with its banks as black boxes named by their parameters, as the reference of its equivalence check names them, and the joined netlist places bank *b* as the part built for it. The join fails when a bank has no part or a part is not placed.

``make gate-equiv`` proves each part equal to its RTL, with the parts below it as black boxes on both sides, so the glue of about 160 cells between the units and the L2's queues and crossbars around its banks are checked too. Each part also has a target of its own, such as ``make gate-equiv-txd_l2_bank_3`` or ``make gate-equiv-glue``. A bank's netlist checked against the reference of another bank number is refused, so the check tells the banks apart. The L2 picks the response room of a requester by comparing the port index that a bank returns with each requester's number, so an index past the last requester reads no room. A bank never returns such an index, but with the banks as black boxes the checker cannot know that, and when the L2 read the room by indexing, which leaves the value open past the last requester, its proof ended without an answer (no relation between the registers found, 1,529 s, 2.1 GB).

``make gate-sim`` runs the tests ``gate_smoke``, ``gate_table_err`` and ``gate_version`` of ``dv/gate/full.list`` on the joined netlist, with the platform's cell models and the macro models of ``rtl/lib/macros``. The testbench needs only the sizes of ``syn/layout_sizes.f`` to run at 8 lanes. Every flop of the netlist starts at x. ``dv/gate/txd_gate_known.sv`` is bound into the top and fails the run if a valid, ready or interrupt output is unknown at any edge after the first one in reset. The ``gate_rtl_*`` runs of the same list check the testbench and that check on the RTL at the same size.

The last run of ``make gate`` was on the netlist that ``make pnr-synth-txd_inline_top`` builds from the present RTL, apart from the L2's selection of the response room, which changed after it. It ran on two cores with ``GATE_J=1`` and ``EQUIV_THREADS=2`` and passed in 46 minutes, with every control output known from the first edge after reset. After that change the L2 part was synthesized and proved again (``make gate-equiv-txd_l2``), the other parts and the glue being unchanged, and ``make gate-sim GATE_J=1`` was rerun on the joined netlist of 1,272,526 cells with 305,952 flops and 2,160 macros. Its three tests passed, one at a time, in 63, 253 and 620 seconds (1,036 seconds of CPU). The proofs ran one after another, with the figures of the table below.

On the release 1.1.2 RTL, ``make pnr-synth-txd_inline_top PNR_SYNTH_J=2`` built the glue and the 19 parts in 20 runs (340 s of CPU, 2.7 GB at most) into a joined netlist of 1,399,781 cells, 316,305 flops and 2,304 macros, with the operand collector counted eight times. ``make gate-equiv`` proved the glue and 18 of the 19 parts: ``txd_l2`` (106,391 cells) in 46 s, each bank (29,214 to 29,606 cells, 7,740 flops, 33 macros) in 11 to 13 s, ``txd_cluster`` in 90 s, ``txd_match`` in 101 s, ``txd_ctrl`` in 63 s, ``txd_fcm`` in 48 s and the others in 5 to 19 s. ``txd_xpipe`` got no answer after 1,783 s (3,097 s of CPU, 6.62 GB), with bit 39 of ``o_par_l1_report`` undecided and no difference found, so the target fails. ``make gate-sim`` passed its three tests on that netlist in 37, 265 and 574 s. The table gives the earlier run. In release 1.1.4 the L2 bank chooses its tag write apart from its stage 0 read. ``make gate`` was not run again after that change; each bank's routed netlist from the new RTL was proved equal to the bank of its own number by ``make pnr-txd_l2_bank_0`` to ``make pnr-txd_l2_bank_7``.

.. list-table::
   :header-rows: 1
   :widths: 22 12 10 12 12 12 20

   * - Part (``make gate-equiv-PART``)
     - Cells
     - Flops
     - Result
     - Wall time
     - CPU time
     - Peak memory
   * - ``glue``
     - 161
     - 2
     - proved
     - 4 s
     - 3 s
     - 0.19 GB
   * - ``txd_xpipe``
     - 354,567
     - 82,126
     - proved
     - 955 s
     - 965 s
     - 5.31 GB
   * - ``txd_l2``
     - 106,449
     - 30,455
     - proved
     - 87 s
     - 94 s
     - 1.66 GB
   * - ``txd_l2_bank``, one for 8 banks
     - 28,649
     - 7,655
     - proved
     - 25 s
     - 27 s
     - 0.68 GB
   * - ``txd_cluster``
     - 94,510
     - 13,473
     - proved
     - 125 s
     - 136 s
     - 2.12 GB
   * - ``txd_opcoll``, one for 8 lanes
     - 12,375
     - 3,192
     - proved
     - 10 s
     - 11 s
     - 0.40 GB
   * - ``txd_match``
     - 124,600
     - 26,464
     - proved
     - 281 s
     - 300 s
     - 3.29 GB
   * - ``txd_payload_buf``
     - 46,787
     - 9,859
     - proved
     - 36 s
     - 52 s
     - 1.42 GB
   * - ``txd_fcm``
     - 76,856
     - 19,270
     - proved
     - 107 s
     - 148 s
     - 2.26 GB
   * - ``txd_ingress``
     - 21,221
     - 4,841
     - proved
     - 19 s
     - 28 s
     - 0.67 GB
   * - ``txd_ctrl``
     - 67,895
     - 16,947
     - proved
     - 97 s
     - 155 s
     - 1.92 GB
   * - ``txd_axi_master``
     - 28,768
     - 8,891
     - proved
     - 15 s
     - 20 s
     - 0.62 GB
   * - ``txd_egress_inline``
     - 22,520
     - 6,848
     - proved
     - 13 s
     - 18 s
     - 0.61 GB

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Testbench
     - What it checks
   * - ``dv/unit/lib``
     - FIFO, pipeline register, arbiter and RAM wrappers against queue and array models, with resets in mid-traffic
   * - ``dv/unit/xpipe``
     - Transition pipeline, L1 and MSHRs against a table model: every result at four cycles, every parked step woken once with its own word, bank conflicts with and without broadcast, all lanes missing one line, MSHR exhaustion, fills racing misses, error fills, L1 clear
   * - ``dv/unit/cluster``
     - A whole cluster against a step function: every byte of every thread stepped once and in order, accepts, final states, thresholds, the oldest-first fallback, windows across rows and pages, utilization with L1-resident tables. A model of the warp slots, kept from formations, picks, write-backs, folds and steers, checks every pick's lanes and entries, that every pop is a formation of all ready lanes or a steer of a lane's FIFO head into the join entry of the slot the ranking names, that the fullest ready slot issues unless the fallback picks, that a ready slot issues within the oldest-first bound plus 24 cycles, that a slot switches out at the write-back of its 16th issue, and that a fold moves exactly the stayed threads whose lanes are free in a target at least as full, not in write-back and with issues left. ``cluster_fold``, ``cluster_fullest``, ``cluster_cap_fold``, ``cluster_fold_flight`` and ``cluster_starve`` require a fold, a pick that passes over a thinner ready slot, a capped switch-out of a slot that took a fold, a fold into a slot in flight, and a slot starved past the bound. ``cluster_steer`` requires steers, steers into a slot in flight and past a thinner open slot, and thin slots that empty into fuller ones. ``cluster_mshr_hold`` fills all 32 MSHRs and checks that a held thread is never issued and is released only after a cycle with a free MSHR. ``cluster_hot_live`` runs the tables of ``cluster_hot_util`` with at most 195 resident threads, about as many as one cluster holds at full size, and claims no figure
   * - ``dv/unit/fcm_ctx``
     - Flow context manager against a context model: hit, eviction and refetch, pinned sets, out-of-order returns, read and write errors, thread-creation rate, and lane balance (``fcm_ctx_balance``: each thread goes to a lane at most 6 threads above the least loaded lane of its cluster)
   * - ``dv/unit/ingress``
     - Ingress against a packet model (``tb_ingress``): rows, pages and links of every packet, descriptors at the start and on read-back, flow order and the segment lock, full table sets, malformed and zero-length packets. Payload buffer against a byte image (``tb_payload_buf``): window and row data at exactly three cycles, no bank granted twice, no window refused for a bank it does not need, the stream hold. Early page freeing against segment and thread models (``tb_page_free``): each page freed in chain order and only once every group of its segment's mask has passed it, pages up to the lowest position free after every quiet spell, a segment without threads freed to its tail, threads that end early, the descriptor freed only after its release and every thread end, and every page and descriptor free when idle. Links of freed pages are rewritten as the pages are reused, so a second walk of a chain would be seen.
   * - ``dv/unit/l2``
     - L2 against a DRAM model with per-line or per-bank latency, out-of-order returns, stalls and injected errors, from six requesters that hold per-bank credits: every request answered exactly once with its own tag and the right data or a justified error, no credit returned that was not spent, nothing open or valid before the reset walk ends, no bank with more than 16 reads out, and every credit back when idle. ``l2_busy_hits`` holds one bank's 16 MSHRs with 2,000-cycle reads and requires its hits within 100 cycles and other banks' answers within 300. ``l2_replay_drain``, ``l2_replay_merge``, ``l2_replay_error`` and ``l2_replay_sweep`` cover stranded replay entries, two reads of one line from one requester, an error on a line with replayed and merged waiters, and a sweep while replays wait. ``l2_full_sweep`` and ``l2_full_reset`` check the walk times at the full bank size
   * - ``dv/unit/cluster`` (L2 port)
     - ``cluster_busy_bank`` holds one L2 bank's credits for 4,000 cycles and requires every miss to another bank to be answered within 200 cycles, then checks every thread against the step function
   * - ``dv/unit/cluster`` (record room)
     - ``cluster_wake_credit`` holds each record while the thread entry of the same number in the next lane is parked, as the merge waits for a flow's slowest group, so wakes find no room for their records. Every thread must finish and match the step function. ``cluster_wake_credit_err`` adds table line read errors. ``cluster_table_err_count`` requires CNT[12]'s cluster count to equal the table-error ends of the threads, also in cycles in which one lane ends a step at S5 and another at a wake
   * - ``dv/unit/ingress`` (malformed packets)
     - ``ingress_partial_beats`` sends malformed packets with partial beats before the last, among them 8, 64 and 2 kept bytes and a last beat that fills two rows, and ``ingress_packed`` sends random ones. The stored rows must hold exactly the kept bytes, packed, and the descriptor their count
   * - ``dv/unit/fcm_ctx`` and ``dv/unit/ctrl``
     - ``fcm_ctx_spread`` creates only single threads on four clusters and requires each cluster to take at least a fifth of them. ``ctrl_err_causes`` requires each error pulse to set only its own INT_STATUS bit, an oversize packet none
   * - ``dv/unit/match``
     - Match unit against a merge model: order with slow and fast walks, ties, list expansion, empty segments, pool reserve and shared credits, intake and event rates
   * - ``dv/unit/ref``
     - The reference model against Python's ``re`` on every generated case

Cover points
------------

The tests report the following cases as reached, and a test that is meant to reach one fails when it does not:

* All 32 lanes of a warp miss the same line (``cluster_same_line``, ``xpipe_same_line``, ``top_same_line``, ``la_same_line``).
* A match straddles two segments (``top_straddle``, ``la_straddle``).
* A flow's next segment arrives while its threads are parked on misses (``top_parked``, ``la_parked``).
* A context is evicted while its flow has pending segments (``top_ctx_evict``, ``la_ctx_evict``).
* A version commits while segments scan, with a 1-byte segment behind it (``top_version_mid``, ``la_version_mid``).
* A request meets the fill of its line in the bank's fill cycle, and a miss arrives as its MSHR frees (the L1 cycle model and ``xpipe_fill_race``).
* A window crosses a row and a page boundary at the payload buffer (``pb_windows``, ``pb_row_ends``, ``pb_random``), and a thread's window fetches move on to the next row and the next page (``cluster_long_pages``, ``top_dr3``).
* A COMMIT reads a hot-row line that returns an error, on a hot-state row and on a start row of an unnamed group (``top_hot_load_err``, ``la_hot_load_err``).
* Events of a flow land before, at and after flow offset 2^32 (``top_offset_wrap``, ``la_offset_wrap``).

Coverage
--------

Line and branch coverage are measured in Verilator, because the simulator counts neither. ``make coverage`` builds each testbench once per define set with ``--coverage-line``, ``--coverage-user``, ``--timing`` and ``--assert``, and runs the tests named in ``dv/coverage/tests.list`` with the seeds and plusargs of their own test lists. Each run must pass as it does in ``make test``, and a run that fails or crashes fails the target. The data of every run that passed is merged with ``verilator_coverage``, and ``dv/coverage/run.py`` reports the lines and branches of every file under ``rtl/`` and their total. Testbench code is left out of the figure (``dv/coverage/coverage.vlt``). The report goes to ``build/coverage/report.txt``, with every point not reached, and the annotated sources to ``build/coverage/annotated``.

The target fails when a run fails, when the data cannot be merged or read, when an RTL file of either shipped build that holds an always block has no data, when an exclusion matches no source line, when a cover point is not reached, or when lines or branches are below 90%. The two tops hold only instances, and Verilator places no point in them. The models of the RAM macros are left out of the file check, because the macro sizes that a build uses depend on its array sizes. ``make ci`` runs it as ``make coverage-ci`` over the shorter list ``dv/coverage/ci.list``, whose runs take a few minutes each in Verilator, beside the tests and three runs at a time. The long top-level runs of ``tests.list`` (1.3 to 3.8 minutes each in Verilator at the optimization below) are left to ``make coverage``. ``make coverage-ci`` passes while ``coverage`` is listed in ``dv/known_failing.list`` and prints the listed reason after the report. A report that cannot be made and an exclusion that matches nothing fail it even then.

A source line counts as reached when any block that holds it is reached, and a branch when any instance in any run takes it.

The RTL modules are kept out of line in Verilator (``dv/coverage/coverage.vlt``), which halves the C++ of ``tb_top``. The code that runs every cycle is compiled at -O1 (``COVERAGE_OPT``), which runs the testbenches about four times faster than -O0. ``COVERAGE_J`` cores are shared by the builds and the runs, which start in the order of ``tests.list``. While runs wait, a build leaves one core to them, so that the runs of finished builds go on beside the long builds of the tops. ``la_oversize_desc`` is first in the list because it runs for over half an hour of CPU. A build's object folder is deleted once its runs are done, and ``COVERAGE_KEEP=1`` keeps the folders and the passing runs of a stopped call whose image and command are unchanged. The failures of waived assertions are counted as they come, and the run's log holds one line for each waived assertion with its count and first failure.

Verilator builds the transition pipeline's testbench (``dv/unit/xpipe``) with ``--unroll-count 1 --unroll-stmts 1``, which ``dv/coverage/run.py`` adds for that testbench alone. With its default limits Verilator unrolls the lane and bank loops of the testbench's checking functions, which are then inlined at every call, and it ran out of memory in its front end. Its lint stage alone grew past 3 GB and did not finish in 400 seconds, while the design without the testbench took 21 seconds. With the loops kept as loops the lint stage takes 52 seconds and 125 MB. The option only changes how loops are compiled, and the RTL's points of that build are merged by source line like those of every other build.

Assertion history in Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator 5.052 gets ``$past`` and ``$stable`` wrong inside generate loops. It keeps one history register for each distinct expression of a module and loads it from the first generate scope that names it, so every later iteration compares its own value with the history of the first. Checks that need a past value inside a generate loop therefore compare with registers that keep the last values, written in the assertion section of their module. These are ``a_count_step`` and ``a_cluster_count_step`` (``txd_counters``), ``a_slot_frozen`` (``txd_ctrl_slot_regs``), ``a_req_stable`` (``txd_reload_queue``), ``a_rd_resp_stable`` (``txd_axi_master``), ``a_req_stable`` (``txd_win_fetch``), ``a_win_req_stable`` (``txd_payload_buf``) and ``a_result_latency`` (``txd_xpipe``). The stall checks compare with ``===``, so an unknown value that holds still passes, as with ``$stable``. Planted faults in copies of the RTL fail each of these checks in both simulators, except the reload queue's, for which no fault was planted, and all of them ran through the coverage flow in Verilator.

.. list-table::
   :header-rows: 1
   :widths: 24 42 34

   * - Check
     - Planted fault (in a copy)
     - Test, failures in the simulator and in Verilator
   * - ``a_count_step``
     - CNT[28] skips a value
     - control unit tests, both fail
   * - ``a_cluster_count_step``
     - a counter of cluster 1 moves without an increment
     - control unit tests, both fail
   * - ``a_slot_frozen``
     - a slot 1 profile changes while the slot is in use
     - control unit tests, both fail
   * - ``a_rd_resp_stable``
     - every response but response 0 flips a data bit while stalled
     - ``top_backpressure``, 47 and 36
   * - ``a_req_stable``
     - the offset of window port 1 toggles while stalled
     - ``cluster_random``, 928 and 990
   * - ``a_win_req_stable``
     - the request of window port 1 toggles every other cycle
     - ``pb_windows``, 525 and 492
   * - ``a_result_latency``
     - bit 0 of lane 1's result entry flips
     - ``xpipe_random``, 32 and 32

``dv/coverage/past_in_generate.sv`` shows the fault in a few lines. Four counters with different steps are checked with ``$past``, against registers kept by hand, and with ``$past`` again in a second loop that visits them in reverse order through nets of the same names. In the simulator every check passes. In Verilator the ``$past`` checks fail in every cycle except those that happen to look at counter 0, and the hand-kept check never fails. To repeat it, run::

   verilator --binary --timing --assert --top-module past_in_generate dv/coverage/past_in_generate.sv
   obj_dir/Vpast_in_generate +verilator+error+limit+1000

``dv/coverage/assert_waivers.tsv`` holds no waiver. A line of kind ``after-first`` would set aside a failure only when it comes from a generate iteration other than the first (a scope ``g_name[N]`` with ``N`` above 0 between the check and its module instance), and a line of kind ``all`` every failure of the check. Waived failures would be counted in the output, and any other assertion failure or error fails the run. ``run.py --report-only`` judges the finished runs again from their logs and exit codes, so that a change to the waivers needs no rerun.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage/exclude.tsv`` with its reason. A line names a file (or ``*``), a kind and the text of the source line it drops. The kind ``synthesis-off`` drops the code between ```ifndef SYNTHESIS`` and its ```endif``, which holds only the counters and checks behind the concurrent assertions. No file or unit is excluded as a whole.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are cover properties in modules bound to the RTL by the coverage builds (``dv/coverage/txd_cover_*.sv`` and ``bind_*.sv``). The bookkeeping they need lives in the testbench, so the RTL is unchanged.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Property
     - Reached when
   * - ``cp_all_lanes_miss_one_line``
     - Every lane of a cluster parks on one MSHR in the same cycle
   * - ``cp_match_straddles_segments``
     - A thread that starts its segment in a state carried over from the flow's previous segment, other than its group's start state, takes an accepting step before its walk has returned to the start state
   * - ``cp_segment_arrives_while_parked``
     - A segment arrives at the ingress for a flow whose previous segment scans and has a thread parked on an L1 miss
   * - ``cp_context_evicted_while_pending``
     - The context cache writes back a flow's context while a segment of that flow waits at the ingress
   * - ``cp_commit_mid_segment``
     - A COMMIT switches the active slot while a flow scans with a 1-byte segment of its own waiting behind it
   * - ``cp_request_meets_fill``
     - An L1 lookup asks for the line that its bank is filling in the same cycle
   * - ``cp_miss_takes_freed_mshr``
     - A miss allocates the MSHR that freed in the cycle before
   * - ``cp_window_crosses_row``
     - A window fetch runs past a 64-byte payload row within its page
   * - ``cp_window_crosses_page``
     - A window fetch runs past its 256-byte page

The two window points are bound to the payload buffer's window ports, where a window that crosses a row or a page is read from two banks. A cluster never offers such a window. It fetches a thread's windows in 16-byte steps from the first byte of the segment, which is the first byte of a page, so every window of the two tops starts at a multiple of 16 and ends within its row. Only the payload buffer's own testbench offers windows at any offset, so ``pb_windows``, ``pb_row_ends`` and ``pb_random`` reach these points, and ``cluster_long_pages`` and ``top_dr3``, which move threads on to the next row and page, do not.

Results
~~~~~~~

``make coverage COVERAGE_J=5`` passed in one call over the whole of ``dv/coverage/tests.list`` on the release 1.1.2 tree, with the unit testbenches and both tops. All 72 runs passed with no assertion waived, in 1,962 seconds of wall time for the builds and runs on five cores, beside a run of ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Result
     - Target
   * - Lines of ``rtl/``
     - 98.2% (2,886 of 2,940)
     - 90%
   * - Branches of ``rtl/``
     - 95.5% (1,648 of 1,726)
     - 90%
   * - Cover points of the test plan
     - 9 of 9
     - every one

``la_cov_random`` passes in Verilator with the weighted fields of the traffic class drawn in ``pre_randomize()``. The per-file figures and every point not reached are in ``build/coverage/report.txt``.

``dv/coverage/ci.list`` runs ``la_ctx_evict`` on the lookaside top with 64 contexts, so that the egress, DMA and page units of that top have data in ``make coverage-ci``, and so that a context is written back while its flow has a segment waiting (``cp_context_evicted_while_pending``).

Design-review cases
-------------------

Each case of the design review has its test named in the Texoma-DFA design review document. The cases of the second reading are run at the top level by ``top_stale_ctx`` and ``top_stale_ctx_reset`` (a stale context in DRAM after reset), ``top_zero_len_end`` (a flow ended by a zero-length packet lets its slot retire), ``top_commit_err`` (a read error during the class-map load fails the COMMIT) and ``top_pinned_set`` (a context set held by write errors).

Commit, offset and flow-end tests
---------------------------------

These tests run on both tops. ``top_hot_load_rewrite`` runs on the inline top only.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``top_hot_load_err``, ``la_hot_load_err``
     - Slot 1 is loaded with a copy of one group's table and a hot state, and with a spare group of 64-entry rows that no profile names. Its COMMIT fails twice while slot 0 scans, first on the last line of the hot-state row and then on the third line of the spare group's start row. The DRAM model alone returns these errors, so the reference model never sees them. After each failure the test checks STATUS, EPOCH, SLOT_EPOCH, commit_fail and ``o_irq``, then scans more traffic on slot 0. With the errors gone, the same slot commits, and new flows step through the hot state while the open flows of slot 0 end
   * - ``top_hot_load_rewrite``
     - As ``top_hot_load_err``, and between the failed COMMITs and the retry the copied table is replaced in DRAM, at the same address, by the table of another group with a hot state of its own. Lines that the failed COMMITs read must not be used by the retry or by the scans of slot 1
   * - ``top_offset_wrap``, ``la_offset_wrap``
     - Four flows are opened, two of them part way through a match, and evicted by filler flows (64 context entries). Their contexts as written back are compared with the reference model, field by field as the interface document lays them out, and their flow offsets are then moved in DRAM to values from 2^32 - 100 to 2^32 - 1. The resumed segments have events before the wrap, at flow offset 0 and after it, and one match starts in the saved state. The contexts are evicted again, the wrapped offsets are compared, and the flows resume from DRAM and end
   * - ``top_zero_len_commit``, ``la_zero_len_commit``
     - A zero-length segment with flow_end, for the last flow bound to slot 0, meets the COMMIT of slot 1. On the inline top the COMMIT is written while the packet is offered, and on the lookaside top the doorbell of its descriptor and the COMMIT are written back to back. Slot 1 becomes active, slot 0 retires, and new flows scan on slot 1
   * - ``top_retire``, ``la_retire``
     - Slots retire three times, slot 0 twice. New flows of one segment each scan on slot 0, then slot 1 is committed with a copy of the tables at other addresses. The states of slot 0's tables are then renumbered in DRAM, which moves every row and match record to another line with the same matches, and slot 0 is loaded again from the same addresses, so a line kept from before its retirement gives wrong events. The copy is renumbered in the same way before slot 1 is loaded again. Each retirement is timed on ``o_irq``, with commit_done and then retire enabled alone. Because the sweep visits the L2 sets on every other cycle, retire must come at least 2 × L2_SETS − 16 cycles after commit_done (1,008 cycles), and until then STATUS must show the old slot as RETIRING. Every event is checked against the reference model, and the run goes on for three sweep bounds after the last retirement with the assertions on

Table memory parity tests
-------------------------

These tests run on both tops, as ``top_par_*`` and ``la_par_*``, on the ``multi`` case with traffic made by the test itself: new flows of 64 to 700 random bytes with a few rule strings planted. Each test injects an error through PAR_INJECT into one word and names that word from what the reference model knows before the traffic is sent. A second copy of the model walks the planned traffic and records every class entry, hot-row word, L1 entry and match-record read that the steps and accepts make. The test then takes the most-read word of the kind it aims at, or the class entry of a byte that every segment contains. An L1 or L2 word is taken only on a line that no other line of the test shares a set with (in its L1 bank, or in its L2 bank), because the first fill into an empty set is in way 0 and the word's index is then known.

A corrected error changes no result, so every test checks each packet, event and verdict against the model without errors, and the exact counters of ``check_counters``, useful steps among them. The parity model (``txd_par_model`` in ``dv/top/txd_ref_pkg.sv``) keeps PAR_INJECT, PAR_CAPTURE and the parity interrupt cause, and a lower and an upper bound for each of the ten parity counters. A word that is read by several steps in flight can fail more than once before it is rewritten or its row is marked invalid, and the interface leaves that number to timing, so a corrected count must lie between 1 and a bound taken from the model's reads of the word. Every other count must be exactly as given. PAR_CAPTURE must hold the injected word, with its lane masked for the L1 and hot-row kinds, whose lane is the lowest that read the word. INT_STATUS.parity must be set, and ``o_irq`` must equal the OR of INT_STATUS and INT_ENABLE.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``top_par_l1``, ``la_par_l1``
     - The most-read L1 entry of the traffic, armed after the COMMIT, takes the injection at the line's first fill. Its later reads are converted to misses
   * - ``top_par_l2_tag``, ``la_par_l2_tag``, ``top_par_l2_data``, ``la_par_l2_data``
     - The tag of way 0, or the most-read entry, of the match-record line that the accepts read most, armed before the line is installed. Later lookups of the line find the error
   * - ``top_par_hot``, ``la_par_hot``
     - The most-read hot-row word, armed before the COMMIT that writes it. A second pass over new flows must then count every hot-row hit that the model gives and no further error, which shows that the row was reloaded
   * - ``top_par_class``, ``la_par_class``
     - The lane 0 class entry of a byte planted in every segment, armed before the COMMIT. A second pass with the same byte finds no further error
   * - ``top_par_class_again``, ``la_par_class_again``
     - The class entry is armed again after the COMMIT, so the reload's write takes the second injection. Single-segment flows ending with the byte are sent one at a time, with no accept on their last step. The segment whose group 0 thread is the first in lane 0 must end with err and one table error, and PCNT[2] must read 1 corrected and 1 uncorrected after it, and 0 and 0 after every segment before it
   * - ``top_par_class_commit``, ``la_par_class_commit``
     - An error in a slot 0 class field, then the COMMIT of slot 1, which writes the slot 1 fields of the same rows. The flows opened on slot 0 before it avoid the byte, and their closing segments must still find the error. Slot 0 then retires
   * - ``top_par_flight``, ``la_par_flight``
     - The slot 0 class error is found while the COMMIT of slot 1 runs, so its reload waits behind the COMMIT. A slot 1 hot-row word is armed just after the COMMIT is written and must be written with the error by that COMMIT's hot-row load, and new flows on slot 1 find it
   * - ``top_par_retire``, ``la_par_retire``
     - A slot 0 start-row word fails in the last segments of the retiring slot 0, and the slot must still become FREE with no reload left. An L2 tag word of a slot 0 class-map line is armed before the sweep, which must take the injection, and the next COMMIT of slot 0 finds the error. New flows on the slot loaded again must count every hot-row hit
   * - ``top_par_regs``, ``la_par_regs``
     - Reset values, refused accesses to PCNT, every field of PAR_INJECT, a second arm and a kind above 4 refused with reg_err, cancelling, and an injection into a cluster that the build lacks, which stays armed while cluster 0 fills the same L1 word. Then a class error with the parity interrupt masked and enabled, a clearing write with valid clear that changes nothing, and after clearing an L1 error captured ahead of a later class error, which is only counted

``top_par_flight`` fails when STATUS never shows reload_busy and commit_busy together while it polls the COMMIT of slot 1.

In the last run, with the parity RTL of the control unit, the clusters and the L2 joined, the twenty tests passed (``make test J=2`` with them named in ``ONLY``). Before the parity ports were connected, every one of them failed on the injection that was never taken.

Several errors in one cycle are not produced at the top level, where one cluster reports, so the capture order within a cycle is left to the control unit's own testbench.

Target tests
------------

The targets are measured at full size (four clusters of 32 lanes, 1 MiB of L2, 8,192 contexts and 2,048 pages) on both variants by the tests of ``dv/top/txd_test_perf.svh``, which read the statistics counters over AXI4-Lite at the edges of the window. ``top_throughput``, ``top_utilization`` and ``top_utilization_mix`` in ``dv/top/test.list`` shorten the warm-up to 2,000 cycles and the window to 3,000, so their figures are taken while the block still fills and claim nothing. The full-length runs, 20,000 cycles of warm-up and a 100,000-cycle window, are listed in ``dv/top/full.list`` for the inline top and in ``dv/lookaside/full.list`` for the lookaside top. They run only when named (``make test ONLY=la_throughput_full TEST_TIMEOUT=3600``) and took 13 to 29 minutes each in the last runs, three at a time on the shared machine. A target is claimed only from them.

The traffic and memory are those of the Performance conditions section of the specification. The generator draws each segment's flow from 2,048 flows and its length evenly from 64 to 1,500 bytes, and plants whole rule strings so that the planted bytes stay at 1% of all bytes made. A segment takes as many strings as the bytes owed so far cover, and one more with a chance in proportion to what remains, and its strings never overlap. In the throughput tests each string is made from a rule drawn from every rule of the service class's groups, with a fresh byte for each class and wildcard every time it is planted. ``dfa_build.py`` writes the rules for this as lists of byte sets (``plant_rules.txt`` of the case), and a rule with alternatives or repeats gets several such lists. The utilization tests plant the case's 256 fixed match strings (``plants.txt``). The throughput groups are built by ``dv/tests/dfa_build.py`` from 960 content rules each (``dv/tests/cases/throughput.json``), and the builder refuses a group outside 31,000 to 34,000 states. At the end of the window each test prints the traffic made in it and fails when the planted bytes lie outside 0.9% to 1.1% of the window's bytes, when a segment lies outside 64 to 1,500 bytes, when the flows of the window are fewer than 95% of those expected from 2,048, or, for the throughput tests, when a group's state count in ``groups.txt`` lies outside the range.

A second throughput traffic is built from ``dv/tests/cases/throughput_trie.json``. Each of its two groups takes rules whose lengths are drawn evenly from 8 to 64 bytes and whose bytes are drawn evenly from 42 characters (the letters in either case, the digits, space and ``./-_:``). One rule in ten has the digit class in the byte before its last, and one in twenty a one-byte wildcard there. Rules are added until their trie passes 30,600 nodes in group 0 and 30,100 in group 1, which gives 857 and 873 rules, 33,874 and 33,866 states and 43 byte classes. The states are numbered in the order that walking the rules, rule after rule, first reaches them, and the states that no such walk reaches (3,235 and 3,737, where a digit class or wildcard meets other rules) follow in breadth-first order. One in ten accepting states with a single rule has it in a list of one. All 64 profiles name both groups, and a flow draws its service class from all 64 at its start. The strings are planted into a random 30% of the segments, at random offsets where they may overlap. In ``top_throughput_trie`` and ``la_throughput_trie`` such a segment takes 3.3% of its bytes on average. Strings are written while the bytes still owed cover them, and one more with a chance of the bytes owed over its length, so 1% of all bytes are planted and the window check of the share applies. In the ``_dense`` tests each such segment is planted until 3.3% of its own bytes have been written. The last string overshoots that share, so about 1.9% of all bytes are planted, which is beyond the 1% of the performance conditions. These tests print the share without checking it. The ``_dense_short`` tests measure a window of 16,000 cycles after 8,000 cycles of traffic. On the lookaside top these tests keep 400 descriptors posted and read the completion ring every 20 cycles, taking every record there before they write CQ_HEAD. Every throughput test prints the figures of each part of its window (5,000 cycles by default, 10,000 or 4,000 in these tests).

Monitors bound through the full-size file lists (``dv/top/txd_acct_*.sv``) account for the window, and the test prints their figures below the counters:

* the 128 issue slots of a cycle, split into lanes that stepped, missed in L1 or lost a bank conflict, lanes that the issued warp left empty, and the lanes of clusters that issued no warp. An empty lane is charged to the best state among its thread entries, in this order: ready but not in the warp, in another warp, parked on a miss, waiting for its window, finished but not yet freed, and no thread.
* the useful steps from issued lanes and from wakes, and the mean cycles between two steps of one thread.
* the resident and ready threads per lane, as the mean over all lanes and the lowest and highest lane means.
* L1, hot-row and L2 hits and misses and DRAM lines per useful step. A line that the L2 answers after a DRAM read of it arrived counts as an L2 miss.
* the mean number of L1 MSHRs that wait for their line, and the time from an L1 miss to the wake of its thread, split for L2 hits and DRAM reads into the wait for the L2 request, the time in the L2 and DRAM, and the time from the fill to the wake.
* the payload pages that are being written, pending behind a segment of the same flow, waiting for a thread, scanning, scanned and waiting for release, and free, and the payload held in the buffer. A page is counted from its pop off the free list until it is returned. In every cycle from reset the page monitor checks that the states add up to the pages taken, that no state is negative, and that the pages taken and the free count of the ingress make up the buffer. A failed check fails the test.

Every target test fails when no segment is completed (a packet released on the inline top, a segment record written on the lookaside top) for 20,000 cycles while segments are in the block, from the start of the traffic to the end of the window.

``la_record_gap`` in ``dv/lookaside/full.list`` runs on one cluster and is also run by name. Its first segment plants a 328-byte literal whose rows no cache holds yet, so that segment takes one DRAM read per byte, and 240 short segments of other flows follow it. It fails unless every other segment has completed at least 20,000 cycles before that first one, because records of different flows have no order between them. Its file list binds the accounting monitors, so the page checks also run on one cluster.

Both variants scan the same tables and the same traffic, and report the same figures. On the lookaside top the traffic is posted as descriptors to rings of 1,024 entries. The host memory model answers reads after 200 cycles at one beat a cycle with no stalls, the host returns completion entries every 16 records, and half of the payloads start at a random byte offset. There the payload held is counted from the DMA read of a payload line to the write of its segment record.

The throughput figures below are from ``make test ONLY="top_throughput_full la_throughput_full top_throughput_full_seed51 top_throughput_full_seed52" TEST_TIMEOUT=5400`` on the present tree, with planted matches drawn from the whole rule set, and those of the trie-order traffic from ``make test J=4 ONLY="top_throughput_trie la_throughput_trie top_throughput_trie_dense_short la_throughput_trie_dense_short" TEST_TIMEOUT=5400`` and ``make test J=2 ONLY="top_throughput_trie_dense la_throughput_trie_dense" TEST_TIMEOUT=5400``. The other figures are from an earlier call of ``make test J=3 TEST_TIMEOUT=5400`` that named the six tests and the two full-size progress tests, on the build before the window prefetch. ``top_utilization_full``, ``top_utilization_mix_full`` and the two extra throughput seeds miss their targets. The four dense trie-order tests fail because they compare their figures with 62.5, a target that does not apply to their traffic. All of these tests are listed in ``dv/known_failing.list``.

.. list-table:: Target figures, 100,000-cycle window at full size
   :header-rows: 1
   :widths: 28 44 28

   * - Test
     - Measured
     - Target
   * - ``top_throughput_full``
     - 62.64 useful steps per cycle (100.2 Gb/s)
     - 62.5 (100 Gb/s)
   * - ``top_throughput_full_seed51``, ``top_throughput_full_seed52``
     - 62.48 and 62.13 useful steps per cycle
     - 62.5 (100 Gb/s)
   * - ``la_throughput_full``
     - 64.37 useful steps per cycle (103.0 Gb/s)
     - 62.5 (100 Gb/s)
   * - ``top_throughput_trie``, ``la_throughput_trie``
     - 67.83 and 72.30 useful steps per cycle
     - 62.5 (100 Gb/s)
   * - ``top_throughput_trie_dense``, ``la_throughput_trie_dense``
     - 43.81 and 46.21 useful steps per cycle, with 1.92% and 1.91% of the window's bytes planted
     - none (the tests compare with 62.5)
   * - ``top_throughput_trie_dense_short``, ``la_throughput_trie_dense_short``
     - 50.72 and 55.29 useful steps per cycle in a window of 16,000 cycles after 8,000
     - none (the tests compare with 62.5)
   * - ``top_utilization_full``
     - 69.3% of issue slots useful (88.74 steps per cycle)
     - 70%
   * - ``la_utilization_full``
     - 73.5% of issue slots useful (94.10 steps per cycle)
     - 70%
   * - ``top_utilization_mix_full``
     - 69.0% with 8 groups mixed (88.31 steps per cycle)
     - 70%
   * - ``la_utilization_mix_full``
     - 73.5% with 8 groups mixed (94.14 steps per cycle)
     - 70%

Progress is measured by monitors bound to the ports of every lane queue and warp scheduler (``dv/top/txd_ready_wait_mon.sv`` and ``dv/top/txd_issue_mon.sv``, in the file lists ``dv/top/files_full.f``, ``dv/lookaside/files_full.f``, ``dv/top/files_progress.f`` and ``dv/lookaside/files_progress.f``). A wait starts in the cycle a thread enters its lane's ready FIFO, as a loser, from a switched-out slot, on a wake-up or with a new window, and ends in the first cycle its lane issues it from a warp slot. A wait over 4,096 cycles fails the test, and so does a wait that is still open after 4,096 cycles. The lane monitors also count the resident threads of each lane from its thread creations and credit returns. The scheduler's pick output also offers a few lanes whose thread has already left the slot and does not issue. Such offers close no wait, and the issues that the monitors count must stay within 2% of CNT[5]. Each progress test prints the longest and mean wait, a histogram of the waits in powers of two, and the share of lane-cycles with at least 24 resident threads.

Given ``+READY_ORDER=1``, the lane monitors also check that each lane serves its ready threads in order. A thread is stamped with the cycle in which its source is seen at the lane queue's ports: a loser at the write-back, a thread of a switched-out slot that was not folded, a wake-up, an arrived window, or a held thread that the lane releases. At each pop the entry taken must carry the earliest stamp among the entries still queued in its lane, and entries stamped in the same cycle may leave in any order. In the present RTL every source reaches the head of an empty FIFO one cycle after it is seen, so the stamps are compared without slack. A design that pushes some sources a stage later can be checked with ``+READY_ORDER_SLACK``, which lets a pop pass over entries stamped up to that many cycles earlier and is refused above 2. The check also fails when the sources reach an empty head at times further apart than the slack, when a source is never timed, when an entry is made ready while still queued, when a pop takes an entry that was never seen entering its FIFO, or when no pop finds another entry queued. At the end of the run it prints the pops out of order in each lane and the worst inversion, as the number of earlier entries passed over and the cycles by which the earliest of them was ready first.

The progress load uses the ``progress`` case, with two regex groups whose tables stay in the L1 and two literal groups of 32,744 states whose tables live in DRAM, mixed in profiles of three or four groups. Segments of 64 to 256 bytes on 2,048 flows are offered at full rate, so the lanes fill before the pages run out. WARP_CTRL sets a switch threshold of 4 lanes, which keeps slots in use until nearly every lane has left, with the oldest-first bound at its reset value. DRAM reads answer after 100 to 150 cycles. Every 2,000 cycles new output stalls are drawn, from none to bursts of up to 192 cycles, and on the lookaside top new host write stalls and pauses are drawn with a completion ring of 16 entries. After the window the input stops and the block drains, so the scoreboard checks every packet and event.

.. list-table:: Progress tests
   :header-rows: 1
   :widths: 24 20 56

   * - Test
     - List
     - Run
   * - ``top_progress_full``, ``la_progress_full``
     - ``full.list``
     - 20,000 cycles of warm-up and a 100,000-cycle window at full size. They fail unless at least 24 threads are resident in half of the lane-cycles of the window, the input is held at some time, and on the lookaside top a record fills the completion ring. Run them with ``make test ONLY="top_progress_full la_progress_full" TEST_TIMEOUT=5400``
   * - ``top_progress``, ``la_progress``
     - ``test.list``
     - The same load and checks on one cluster with 512 pages (``dv/top/files_progress.f``, ``dv/lookaside/files_progress.f``), with 6,000 cycles of warm-up and a 10,000-cycle window
   * - ``top_ready_order``
     - ``test.list``
     - The load of ``top_progress`` with a 2,000-cycle window and the order check on
   * - ``top_starve``
     - ``test.list``
     - One cluster under a sustained load of L1-resident tables with a switch threshold of one lane and the oldest-first bound at 65,535, so that a thin slot competes with fuller ones. It fails if any wait is over 4,096 cycles
   * - ``top_starve_reset``
     - ``test.list``
     - The same load at the reset bound of 256 cycles. It passes only if no wait is over 4,096 cycles
   * - ``top_starve_scarce``
     - ``test.list``
     - The tables of ``top_starve`` on 114 flows, about seven threads per lane, with every payload byte 0x41, so that each step reads its group's start row and no lane loses its bank. The switch threshold is one lane and the oldest-first bound 65,535. The segments held in the block are not limited, the window is 20,000 cycles and the stay-wait check is on (``+STAY_WAIT=1``). It fails if any ready wait or stayed wait is over 4,096 cycles
   * - ``top_starve_long``
     - ``test.list``
     - The load and checks of ``top_starve_scarce`` on 1,024 flows with segments of 3,072 to 6,144 bytes, 3,000 cycles of warm-up and a 60,000-cycle window. About 110 segments fill the payload buffer and run for some 20,000 cycles before the first one ends. The block is reset after the window instead of draining (``+DRAIN=0``), so the scoreboard does not check the packets and events still in the block
   * - ``top_starve_oldest``
     - ``test.list``
     - The load of ``top_starve`` with segments of 512 to 1,024 bytes and no planted matches, at an oldest-first bound of 8 cycles. It fails if a thread issues more than 38 cycles (the bound plus 30) after its pop from the ready FIFO into a formed slot or a join entry, or if any wait is over 4,096 cycles

In the last runs (``make test ONLY="top_progress la_progress top_starve top_starve_reset"``), every lane of ``top_progress`` and ``la_progress`` held 32 threads through the whole window, and the longest wait was 506 cycles on both tops (mean 316 and 320 cycles). ``top_starve_reset`` saw at most 506 cycles as well.

``top_starve`` was first written to fail the design, on the expectation that at the largest oldest-first bound a thin slot would lose to fuller ones for over 4,096 cycles. A slot now switches out within 16 issues whatever the bound, and its threads return to their ready queues, so this load starves no thread: the longest wait was 568 cycles (``top_starve_reset``: 562). The test now checks what the architecture promises at that bound, that no ready wait passes 4,096 cycles. With the steering of ready threads into join entries, ``top_starve`` closed 192,678 waits in its last run, the longest of 305 cycles (mean 24.0), with 28.7 threads resident per lane on average.

The monitors also time each thread from its pop out of the ready FIFO to its first issue, which the specification bounds by the oldest-first bound plus 30 cycles. Four deliberate test bugs of the mutant table, each planted in a copy of the RTL and run at the one-cluster size in ``make mutants-ci`` (see Mutants), show that the monitors fail when a thread is kept waiting. M38 puts a thread that lost its bank at the head of its lane's ready FIFO instead of its tail, and M42 does the same with a thread woken by a fill. The order check of ``top_ready_order`` fails on both, because threads that became ready later pass over the waiting ones. Neither keeps a thread waiting past the bound, so ``top_progress`` passes on both (see Mutants). M43 makes the oldest-first fallback take the fullest ready slot, and ``top_starve_oldest`` fails on it with threads issued up to 50 cycles after their pop. M45 removes the 16-issue switch-out cap, and ``top_starve_long`` fails on it by the ready-wait check and the stay-wait check described below. M44 raises the cap to 31 issues and is caught by the slot model of ``cluster_steer``, not by a monitor.

Given ``+STAY_WAIT=1``, the lane monitors also time the threads that stay in their warp slot. A write-back that sends a thread to none of its ready FIFO, the parked, fetch or ending state or the hold leaves it active in its slot, ready to issue again. Its wait starts at that write-back, or six cycles after its issue if that is earlier, and ends at its next issue. The wait goes on if the slot switches out first and the thread passes through its ready FIFO. The times come from the lane queue's write-back results and pops and from the scheduler's issues, never from the scheduler's slot ages. A stayed wait over 4,096 cycles fails the test, and so does one still open past 4,096 cycles at the checks made every 256 cycles, at the end of the window and after the drain. A write-back that leaves a thread in its slot with no issue seen fails as well, and so does a run in which no stayed thread issues again. The count, longest and mean of the stayed waits are printed beside the ready waits. In the present RTL every write-back comes exactly six cycles after its issue.

In ``dv/mutants/mutants.tsv`` M45 sets ``ISSUE_CAP`` to ``1 << 30`` and names ``top_starve_long``. M44 sets it to 31 and names ``cluster_steer``, whose slot model fails a slot that issues past 16 without switching out. With ``1 << 30`` the fault survived ``top_starve_scarce`` once the lanes' ready queues became first-in first-out and the traffic stream changed, because the longest stayed wait was 4,017 cycles, under the test's bound of 4,096. The rest of this paragraph gives the earlier runs, in which M44 set ``ISSUE_CAP`` to ``1 << 30``. That takes the cap out of the switch-out, out of the rule that opens a slot to joins and folds only while it has two issues left, and out of the count of slots in use that governs thin formations. Without the cap a slot stays in use for as long as joins refill it, and a thin slot can wait behind seven fuller ones for thousands of cycles. Its threads have all issued before, so they are active rather than ready, and only the stay-wait check times them. No load was then found on which the fault keeps a ready thread waiting over 4,096 cycles (see the table below), which is why ``top_starve_scarce`` runs with the stay-wait check on. With the cap its longest stayed wait was 70 cycles (53 in the window) over 1,307,620 stayed waits, with a mean of 1.3 cycles, and its longest ready wait 57 cycles. Without the cap a stayed thread of lane 7 waited 5,210 cycles during the drain, as the flows ended, and the test failed when that wait passed 4,096 cycles. Its longest ready wait was 1,094 cycles. A monitor of the scheduler's slot ages, bound for an earlier run of the same load and not part of the testbench, gave a slot wait of 5,209 cycles.

A ready thread enters a slot only by a formation or a join. A formation needs an empty slot, which only a switch-out leaves, and the cycle after a switch-out is an issue cycle that no slot in rotation claims, so the fullest waiting slot issues then. A join goes to the fullest open slot with its lane free, so it reaches a thin waiting slot only when every fuller open slot already holds that lane. Each join raises the waiting slot's count, which no write-back lowers, while every slot that issues loses the lanes whose windows end at its write-back (a window lasts 16 steps), so a waiting slot that takes joins soon becomes the fullest ready slot. The longest ready wait, 1,679 cycles, was in a slot that took five joins while every slot in rotation still came to its pick with more threads. Without bank conflicts the longest was 1,461 cycles, in a slot formed after a switch-out with two threads, which took no joins and waited until a slot in rotation came to its pick with fewer threads.

``top_starve_long`` catches the fault without the cap. In ``make mutants ROWS=M45`` (79 seconds, 101 seconds of CPU with the compile of the mutant's copy) the first ready wait passed 4,096 cycles 9,000 cycles into the window, and 9 ready waits and 18 stayed waits passed it in all. The longest ready wait was 22,153 cycles and the longest stayed wait 10,204 cycles, with 6.0 threads resident per lane on average. With the cap, ``make test ONLY=top_starve_long`` gave a longest ready wait of 54 cycles and a longest stayed wait of 94 cycles, in 107 seconds of CPU with a fresh compile. The waits depend closely on the load. The other ``top_starve_long`` rows of the table below were run by hand with the seed or the plusargs changed, on copies of the tree with and without the fault, and each ran its full 60,000-cycle window. At seed 59 a single wait passed the bound, 49,000 cycles into the window, and it was still open at the end of the window. Shorter or longer segments kept every wait without the cap under 2,200 cycles, and so did 114 flows, on which fewer threads were resident per lane (4.2 and 5.2).

The table gives the longest ready wait of each run, the longest wait of a ready slot where the monitor of the slot ages was bound for the run, and the longest stayed wait where the stay-wait check was on. The rows that give a number of flows use the load of ``top_starve_scarce`` with those flows and a window of 10,000 to 60,000 cycles. The rows that give segment lengths use the load of ``top_starve_long`` with those lengths. At any smaller oldest-first bound the fallback limits the wait of a slot to the bound plus 24 cycles, whatever the cap.

.. list-table:: Waits without the 16-issue cap, oldest-first bound 65,535
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Load
     - Ready wait, with cap
     - Ready wait, no cap
     - Slot wait, with cap
     - Slot wait, no cap
     - Stayed wait, with cap
     - Stayed wait, no cap
   * - ``top_starve``
     - 312
     - 426
     - not measured
     - not measured
     - not measured
     - not measured
   * - ``top_starve_scarce``
     - 57
     - 1,094
     - not measured
     - 5,209
     - 70
     - 5,210
   * - 114 flows, at most 456 segments held, 10,000-cycle window
     - 94
     - 338
     - not measured
     - 1,540
     - not measured
     - not measured
   * - 114 flows, 30,000-cycle window
     - 100
     - 1,463
     - 98
     - 3,868
     - not measured
     - not measured
   * - 96, 112, 114, 115 and 117 flows
     - not run
     - 481 to 1,134
     - not run
     - 1,958 to 5,625
     - not measured
     - not measured
   * - ``top_starve_oldest`` at the bound of 65,535 and a threshold of one lane, 116 flows, 60,000-cycle window
     - not run
     - 1,679
     - not run
     - 2,624
     - not measured
     - not measured
   * - ``top_starve_long``, seed 58
     - 54
     - 22,153
     - not measured
     - not measured
     - 94
     - 10,204
   * - ``top_starve_long``, seeds 59, 60 and 61
     - 54 to 68
     - 15,043 to 26,924
     - not measured
     - not measured
     - 73 to 88
     - 5 to 5,902
   * - Segments of 1,024 to 6,144, 2,048 to 3,072, 2,560 to 5,120 and 4,096 to 8,192 bytes, seeds 58 and 59
     - not run
     - 8 to 1,219
     - not measured
     - not measured
     - not run
     - 1 to 2,167
   * - 114 flows, segments of 2,048 to 4,096 and 3,072 to 6,144 bytes, seed 58
     - not run
     - 8
     - not measured
     - not measured
     - not run
     - 2 and 4

``make test J=3 TEST_TIMEOUT=5400 ONLY="top_progress_full la_progress_full"``, run with the four throughput and utilization tests of each top, passed on both tops at full size (808 and 1,430 seconds), with every packet and event of the drain checked. In the 100,000-cycle window of ``top_progress_full`` 1,601,178 waits closed, the longest of 72 cycles (mean 5.7), with 32.0 threads resident per lane on average and at least 24 in every lane-cycle. Its histogram in cycles was 0-7: 1,243,315, 8-15: 346,382, 16-31: 10,012, 32-63: 1,439 and 64-127: 30, and the longest wait of the whole run was also 72 cycles. In ``la_progress_full`` 1,286,285 waits closed in the window, the longest of 90 cycles (mean 5.3), with 32.0 threads resident per lane, 4,356 records that filled the completion ring, and a histogram of 1,108,725, 171,033, 6,031, 481 and 15 in the same bins. The longest wait from a pop out of the ready FIFO to the first issue was 67 cycles on the inline top and 53 on the lookaside top.

``top_random_1`` to ``top_random_4`` send constrained-random traffic (``dv/top/txd_traffic.svh``) on fixed seeds, and ``top_counters_all`` checks every statistics counter against the reference model and the testbench's own counts. ``la_random_1`` to ``la_random_4`` send the same traffic to the lookaside top, with a host profile drawn every 40 segments, from a fast host to a slow one. A malformed segment becomes a descriptor whose payload read fails, and an oversize one becomes, in turn, a length error and a descriptor of 65,535 bytes. Two descriptor reads and one record write fail as well. Before the record write fails, the test lets the completion ring drain, and eight segments later it sets the ring up again, as the interface document advises. The record that failed is checked as the W channel carried it.

Counter tests
-------------

``top_counters_hot``, ``top_counters_stall``, ``la_counters_hot`` and ``la_counters_stall`` check the stall, hot-row, cycle and per-cluster counters of the Counters section of the interface document. They read every counter once the traffic has drained and the block has been idle for 200 cycles, so every counter must be exact. Their file lists (``dv/top/files_cnt.f``, ``dv/top/files_cnt_full.f`` and ``dv/lookaside/files_cnt.f``) bind monitors to the ports of every cluster, transition pipeline and L2 bank, of the DRAM master and, on the lookaside top, of the egress. The expected values come from these sources:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Expected value
   * - CNT[4], CNT[27], CCNT[c][0], CCNT[c][5], CCNT[c][7]
     - The reference model's useful steps, hot-row hits and window fetches of each thread, placed on the cluster whose thread-creation port took that thread. Threads are matched in creation order per flow and group index, and every thread of the model must have been created once
   * - CCNT[c][1]
     - Lanes seen at the issue port of the cluster's transition pipeline
   * - CCNT[c][2]
     - At least the lanes whose result leaves the pipeline parked, and at most those plus the lanes that lost
   * - CCNT[c][3], CCNT[c][4]
     - At most the lanes whose result is a loss
   * - CCNT[c][6]
     - Cycles in which a thread created on the cluster has not yet returned its credit and no warp is picked. A warp picked in S0 is seen at the pipeline's issue port one cycle later
   * - CNT[23]
     - Inline: cycles with TVALID high and TREADY low on either output, counted at the testbench's ports. Lookaside: cycles in which the egress's completion ring is full while a record is offered to it, or AWVALID or WVALID of the ring master is high with its READY low
   * - CNT[25]
     - Between two bounds, summed over the banks. A cycle counts at most when the bank has a request open and 16 lines (line and version slot) that were asked for and not yet answered, because an MSHR is held only for such a line and, outside a sweep, never two for one line. A line stays counted for 2 cycles after its last answer. A cycle counts for certain when the bank's DRAM port shows 16 line reads in flight or offered, which hold all 16 MSHRs, and a request is known to sit in the replay queue. The monitor takes such requests from those that had no read of their line in flight when they were taken. Until a read of its line is offered, such a request cannot have merged or allocated in a cycle in which all 16 reads are on the port, so it is parked, or in stage 0 to 2 (up to 2 cycles after it was taken), or a hit on its way out. A hit enters the bank's response queue of 8 entries from stage 3 and shows at the output a cycle later. From then on the output stays valid and passes at most 8 answers up to the request's own, however long the requester holds its ready low. Walking back from the answer under these rules gives the earliest cycle the request can have shown there. The span that counts for certain runs from 3 cycles after the request was taken to the earlier of 2 cycles before that cycle and the cycle before a read of its line is first offered, and only its cycles with all 16 reads on the port count. Every request that a bank takes must be answered
   * - CNT[26]
     - Between two bounds. A cycle counts for certain when a read is offered at the master's L2 or context request ports and the reads on the AXI port fill every tag that it may use: 120 for an L2 read, where context reads beyond 8 also take shared tags, and 128 for a context read. A read on the AXI port holds its tag from ARVALID until its read data, because a tag is taken before ARVALID and freed after the data. A cycle counts at most when a read is offered, or taken and not yet issued, while the reads taken and not yet handed back to their requester (or handed back in the last 2 cycles) could fill those tags. More than 120 L2 reads on the AXI port at once fail the test
   * - CNT[28]
     - Two reads. Each returns the cycles since reset at its address handshake (measured: no lag, the data follows 3 cycles later), so their difference equals the cycles between the handshakes
   * - CNT[4] to CNT[8], CNT[19], CNT[24], CNT[27]
     - The sum of their cluster counters. The CCNT words of a cluster that the build does not have read 0

``top_counters_hot`` and ``la_counters_hot`` run the one-cluster build on L1-resident tables whose groups name a hot state, under output backpressure or a slow host that holds the completion ring of 16 entries full. On the lookaside top the hot test also fails if the ring is never full while the egress has a record to write.

``top_counters_stall`` runs the full-size build, and ``la_counters_stall`` the one-cluster build with a context cache of 64 entries, under a slow receiver. Both first send one segment on each of their old flows (384 at full size, 32 on one cluster) that walks the first 24 bytes of a match string of the 32K-state case, while DRAM reads take 100 cycles. The DRAM is then slowed to 1,000 cycles at full size (400 on one cluster) with up to 50 cycles of jitter. Each following segment carries 10 short walks, each made of the first 4 to 24 bytes of a match string and one last byte. A walk finds its path in the L2, and the test picks its last byte from the reference model's tables so that the last step reads a line that no walk has read before. The walks end on the eight L2 banks in turn. For each walk the test draws match strings and depths until one can end on a new line of the bank whose turn it is, taking the bank of a line from the package function ``l2_bank_of``, and else ends it on any new line. With the last byte drawn at random, 3,106 of the 4,000 walks ended on a new line, the L2 reads on the AXI port peaked at 110, and the tags were never exhausted. Spread over the banks, 3,993 walks end on a new line (539, 454, 454, 539, 541, 461, 461 and 544 on banks 0 to 7). The walks alternate between match strings of group 0 and group 1, so the threads of both groups, which sit on different clusters, keep every L1's MSHRs busy with L2 misses. Every other segment opens a new flow without flow_start, so that the context manager keeps 16 context reads in flight beside the table reads. The tests print the DRAM reads in flight every 1,000 cycles.

Each counter test fails when a counter that it aims at stays at 0: output held, no ready warp, hot-row hits and the useful steps and windows of every cluster in every test, L1 misses and MSHR refusals in the stall tests, and L2 MSHRs full and read tags exhausted at full size. At full size the L2 reads on the AXI port peak at 113, so the 120 L2 reads that would exhaust the shared tags alone are not reached. The tags are exhausted in the cycles in which 16 context reads are out beside 112 or more L2 reads. On the L2 from before its credit and replay changes, CNT[26] read 181, between the bounds of 168 and 252, CNT[25] read 39,863, between 36,582 and 40,604, and ``top_counters_stall`` passed. On the present L2 the L2 reads alone reach 120 and CNT[26] reads 5,537, between 4,606 and 7,337. CNT[25], which now counts the cycles in which a bank's replay queue holds a request and no MSHR is free, reads 74,201, between 68,542 and 105,665, and ``top_counters_stall`` passes.

On the shared machine they were measured on, two at a time, ``top_counters_hot`` ran for 100 s, ``la_counters_hot`` and ``la_counters_stall`` for about 90 s each, and ``top_counters_stall``, which simulates about 55,000 cycles at full size, for about 4 minutes. With the walks spread over the banks it simulates about 69,000 cycles and took 482 seconds of CPU, 16 minutes at a load of about 30. Its line in ``dv/top/test.list`` gives it a wall-time limit of 2,400 seconds (``+TIMEOUT=2400``, read by the test runner), because in a CI run beside the other tests it passed the 900 seconds that the others get. The failures that these tests find are listed in ``dv/known_failing.list``.

Release defect tests
--------------------

These tests run on both tops, from ``dv/top/txd_test_defects.svh``. Most of them build random tables in the DRAM model from the test itself, place them in groups 8 and up beside the ``smoke`` case, and name them in profiles 8 to 11. Transitions go to random states, and an accepting state has one rule or a list. The reference model walks the same tables, so every packet, event and verdict is checked against it, and the exact counters of ``check_counters`` are compared at the end. After the traffic each test checks that INT_STATUS holds exactly the causes that its errors raise, that ``o_irq`` equals the OR of INT_STATUS and INT_ENABLE (all ones), and that the causes clear. On the lookaside top a payload read error takes the place of the malformed packet and a length above 65,535 that of the oversize packet, because the rings have neither.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``top_wake_credit``, ``la_wake_credit``
     - One cluster of 8 lanes and DRAM reads of 20 cycles. Six random tables of 312 states, 16 classes and 16-entry rows (20 KiB each, more than the L1 together), 4% of states accepting and 40% of those with lists of up to three rules. Each profile names four distinct groups, and 120 segments of 1 to 300 bytes go to 40 flows. Every packet and event must leave, and the watchdog fails the test after 20,000 cycles without progress
   * - ``top_wake_credit_err``, ``la_wake_credit_err``
     - As ``top_wake_credit`` with two groups a flow, 128 flows and 8% of states accepting, and one table line of each table, away from the start rows, returning a read error. The verdicts carry err and INT_STATUS.table_read_err is set
   * - ``top_wake_credit_lists``, ``la_wake_credit_lists``
     - As ``top_wake_credit`` with two groups a flow, 200 segments of up to 300 bytes, 1% of states accepting and every accepting state holding a list of 127 to 255 rules
   * - ``top_malformed_beats``, ``la_malformed_beats``
     - One group accepts after every byte. Flow 3 sends a malformed packet of beats with TKEEP 0xFF, all ones and 0x3 (74 kept bytes), then a 3-byte segment. The packet must leave as exactly its 74 bytes in order, in a full beat and a beat with TKEEP 0x3FF (the scoreboard checks that every packet leaves in full beats and one last beat), and the events of the next segment must carry flow offsets 75 to 77. Then 60 random malformed packets of two to five beats follow, each with a partial or holed beat before the last and followed by a scanned segment of its flow. On the rings the same layouts become payload read errors of the same lengths
   * - ``top_table_err_count``, ``la_table_err_count``
     - One cluster of 8 lanes, four groups a flow over four random tables of 312 states without accepts, 5% of whose transitions go beyond the state bits, and 400 segments on 200 flows. CNT[12] must equal the walks that the model ends on a table error, CNT[4] its useful steps and CNT[27] its hot-row hits
   * - ``top_cluster_spread``, ``la_cluster_spread``
     - Four clusters of 8 lanes (the full-size build otherwise). Every profile names one group, a 40-state table that fits in the L1, and 400 segments of 100 to 200 bytes go to 400 flows. Each cluster's CCNT[c][1] must lie between 0.75 and 1.25 times the mean over the clusters. The Texoma-DFA specification (Flows and segments) spreads single threads evenly over the clusters, so each cluster takes about 100 threads, whose steps differ from the mean by about 2% for segment lengths drawn evenly from 100 to 200 bytes. The band leaves room for losers and misses, which the lanes issued include. With single threads spread over both halves of the clusters, each cluster issued within 3% of the mean on both tops
   * - ``top_oversize_irq``, ``la_oversize_irq``
     - A flow whose profile has no groups sends one well-formed packet of 65,600 bytes. It is released truncated and counted in CNT[16], and INT_STATUS must not show malformed. On the rings the descriptor has a length error and INT_STATUS shows ring_err alone

Proofs and models
-----------------

Each proof in ``formal/`` runs SymbiYosys on one unit at the reduced sizes of ``formal/small_sizes.sed`` and the defines and parameters in its ``.sby`` file. The match merge proof narrows its keys and pass-through fields further with ``formal/match_sizes.sed``. The properties sit in a ``*_props.sv`` bind module, written twice: as immediate assertions and single-expression clocked assertions for the proof, and as concurrent assertions for the simulator. Each unit's testbench loads its bind modules through its ``files.f``, so every unit test checks the same properties at the sizes of its testbench. What the proof assumes of its environment is asserted in simulation.

A ``prove`` task by k-induction or PDR holds at any depth, and its depth only bounds the induction length. A ``bmc`` task holds for the stated number of cycles after reset and no further. A ``cover`` task must reach every cover statement of the bind module within its depth, or it fails.

.. list-table::
   :header-rows: 1
   :widths: 16 38 18 10 8

   * - Proof
     - What it shows
     - Task, depth
     - Time
     - In CI
   * - ``txd_hot_arb``
     - Hot-row bank arbitration with 4 lanes: a served lane gets its bank winner's word, a lane that is not served asked for another word of a bank that has a winner, and every winner is a served requester
     - prove, k-induction 4; cover 4
     - 256 s; 54 s
     - both
   * - ``txd_lane_queue``
     - Lane queue of 4 entries: every state move is applied once and only from the state it expects, no entry is lost or duplicated (live and queued counts), a pop takes a ready entry, each pop takes the ready entry pushed first (entries pushed in one cycle in the order of their ports), the ready FIFO's registered head, slots, pointers and count hold exactly the ready entries in that order, a ready, held or fetching entry is passed over at most 3 times, a held thread is released every cycle in which an MSHR is free, and a credit returns only for an ending entry that holds no pool entry or marker. The ``ci`` task proves the same with 2 entries, from a copy of the proof package whose entry count its script lowers.
     - prove, PDR; ci, PDR; cover 24
     - 710 s (657 s of CPU); 5 s (5 s of CPU); 26 s (18 s of CPU)
     - ci and cover
   * - ``txd_mshr``
     - Transition pipeline with 2 lanes, 2 L1 banks and 4 MSHRs: one pending MSHR per line and slot, every parked thread in exactly one waiter list or wake register (the proof holds each lane's wake register as the write-back does, and the MSHR block's flag of it must match its valid), and a watched waiter woken with its line's word within 4 wake opportunities. The L1 data RAM and the address stage's registers are cut free. The ``wide`` task proves the same with 4 lanes.
     - prove, k-induction 8; wide, k-induction 8; cover 16
     - 31 s; 74 s; 61 s
     - prove and cover
   * - ``txd_warp_sched``
     - Warp scheduler with 8 slots, and with 6 slots in CI, at an oldest-first bound of at most 2: a ready slot waits at most the bound plus 3 cycles for every slot, a slot issues at most 16 times and switches out at the write-back of the 16th, folded threads never issue with the target's step in flight and the target is not switched out before they issue, join entries sit only in free lanes of slots in use, are issued before the cap and within the bound plus 30 cycles, and never with the slot's step in flight, every pop is a formation or a steer, a thread of lane 0 is never in two of its ready FIFO, a join entry, a slot and a switched slot's hand-over register, a warp is formed whenever a slot is empty and a lane has waited past the bound, only ready slots issue, a slot has at most one warp in flight, and a warp forms only in an empty slot. The choice of slot for each steered head (the open slot with the most threads, then the fewest issues, then the lowest number, that has the lane free) is checked by the same properties in the cluster testbench, not in the proof. The induction also rests on invariants, which are bound as assertions in the cluster testbench too. Every slot in use holds a thread, joined and folded threads wait only in slots below the cap, and a ready slot is below it. A slot in flight holds exactly the lanes of its issue. While the hand-over and fold target registers are valid, the switched slot is empty and the target is in use, below the cap and not in write-back. The threads of one lane in the slots and the hand-over register have distinct entries (lane 0 only in the proof, where only its FIFO is modelled). A slot waits only while it is ready, its age runs ahead of its wait by at most the step in flight, and a slot in flight has aged and had threads join for at most the cycles that its step has spent in the pipeline.
     - prove, k-induction 12; ci, k-induction 10; cover 24
     - 1,103 s (290 s of CPU); 187 s (38 s of CPU); 284 s (46 s of CPU)
     - ci and cover
   * - ``txd_xpipe_addr``
     - Address stage: the registered line and bank hash match the entry address of the issue
     - prove, k-induction 4
     - 18 s
     - yes
   * - ``txd_xpipe_alloc``
     - No MSHR is allocated in the cycle after a reset cycle
     - prove, k-induction 4
     - 37 s
     - yes
   * - ``txd_l2_bank``
     - L2 bank with 2 MSHRs, 4 waiters, 4 sets and a replay queue of 8 entries, driven by three requesters with one tag bit each and two lines in different sets: every answer goes to a request that is waiting for one, so none is answered twice, the requests held in the stages, waiter lists and replay queue always equal those accepted and not answered, so none is lost, each MSHR sends exactly one DRAM read per allocation and is owned by exactly one of its read, the DRAM and the fill, and each fill answers exactly the waiters merged into its MSHR. Once requests stop, with every response taken and DRAM answering each read in the next cycle, an answer follows the previous one within 16 cycles while any request is owed, so the at most six owed requests are all answered within 96 cycles. The data RAM and the fill data are cut free.
     - bmc 28, bmc 20 in CI; cover 24
     - 859 s, 132 s; 256 s
     - bmc 20 and cover
   * - ``txd_match_merge``
     - Match merge with 4 contexts, 2 segment descriptors and 2 groups: the items of a flow leave in key order, a segment's token leaves after every record of the segment and ahead of every record of the next one, no record leaves twice, the last record of a finished segment carries the token, and every accept record starts a walk
     - bmc 11, bmc 10 in CI; cover 12
     - 121 s, 82 s; 48 s
     - bmc 10 and cover

The times are wall-clock times from one run of ``make formal``, three runs at a time, on a machine shared with other jobs (load about 30 on 8 cores), so an idle machine is faster. The times of the ``ci`` tasks, of the ``txd_mshr`` and ``txd_match_merge`` covers and of the ``txd_match_merge`` bounded proof are from separate runs on the same machine. Those two covers write no VCD traces, because writing them took longer than the search. The ``txd_lane_queue`` times are from separate runs of each task at a load of about 12 on 8 cores. Its 4-entry proof needs 657 seconds of CPU, so it runs only in ``make formal``, and its 2-entry ``ci`` task runs in ``make formal-ci``. A copy of the lane queue whose woken threads enter the head of the FIFO (mutant M42) fails the ``ci`` task on ``a_pop_order`` and ``a_fifo_image``, at step 9 of the trace. The ``txd_warp_sched`` times from runs with join entries at a load of about 25, three of its tasks at a time, so their CPU times are the figures to compare. The 8-slot ``txd_warp_sched`` proof needs 290 seconds of CPU, so it runs only in ``make formal``, and its 6-slot ``ci`` task runs in ``make formal-ci``. At depths 12 and 10 the induction of both tasks succeeds one step before the full depth. The base case grows steeply with depth, and a run at depth 14 was stopped after 16 minutes in the thirteenth step of its base case. The ``txd_mshr`` proofs were timed again on an idle machine: the 2-lane proof took 31 seconds (37 seconds of CPU) and the 4-lane ``wide`` task 74 seconds, both unbounded by k-induction at depth 8. With about 40 other jobs on the 8 cores they took 54 and 70 seconds of CPU in 14 minutes, so the earlier times were set by the machine's load. The 2-lane proof therefore runs in ``make formal-ci`` and the 4-lane one in ``make formal`` only.
``make formal-ci`` runs the tasks marked as in CI, three at a time (``FORMAL_JOBS``). Each must pass within 300 seconds of CPU time (``FORMAL_CI_CPU``) and 3,600 seconds of wall time (``FORMAL_CI_TIMEOUT``). The wall-time limit only stops a run that hangs, because the wall time of a run on a shared machine depends on the other jobs. The budget was 180 seconds of CPU and 900 seconds of wall time until ``txd_mshr.prove`` took 187 to 189 seconds of CPU, solvers included, in two runs on the loaded machine, and passed the 900 seconds in a CI run.

The CPU time counted is the user and system time of sby and of every process below it (Yosys, the solver wrappers and the solvers), as ``formal/cpu_budget.py`` measures it. The script runs sby and adopts every process whose parent ends before it, so a solver that sby stops without waiting for it is still counted. When sby exits, any process of the run that is still running is stopped, and the figure is read once every process has been reaped. While the run goes on, the script reads the CPU time of the live processes from ``/proc`` once a second, adds that of the processes already reaped, and stops the whole run as soon as the total passes the budget. A run fails on either limit, on any result other than a pass, and when its CPU time cannot be read: without ``/proc``, when orphaned processes cannot be adopted, or when the final figure is below the one seen while the run went on. sby's own elapsed process time is printed beside the figure.

Every task passed in one run of ``make formal-ci FORMAL_JOBS=2``, two runs at a time on a machine shared with other jobs (load average 8 to 11 on 8 cores). The ``txd_lane_queue.ci`` row is from a separate run, after the task was added. The CPU times below are counted as described above. sby's own count was 1 to 2 seconds lower in every task, and no process outlived sby in any of them. The largest task, ``txd_mshr.prove``, took 157 seconds of CPU in an earlier run of the same target.

.. list-table::
   :header-rows: 1
   :widths: 30 20 14 14

   * - CI task
     - Mode, depth
     - CPU time
     - Wall time
   * - ``txd_hot_arb.prove``
     - k-induction 4
     - 26 s
     - 36 s
   * - ``txd_hot_arb.cover``
     - cover 4
     - 7 s
     - 13 s
   * - ``txd_lane_queue.ci``
     - PDR, 2 entries
     - 5 s
     - 5 s
   * - ``txd_lane_queue.cover``
     - cover 24
     - 10 s
     - 13 s
   * - ``txd_warp_sched.ci``
     - k-induction 10
     - 34 s
     - 45 s
   * - ``txd_warp_sched.cover``
     - cover 24
     - 55 s
     - 78 s
   * - ``txd_xpipe_addr.prove``
     - k-induction 4
     - 3 s
     - 6 s
   * - ``txd_xpipe_alloc.prove``
     - k-induction 4
     - 7 s
     - 10 s
   * - ``txd_mshr.prove``
     - k-induction 8
     - 176 s
     - 204 s
   * - ``txd_mshr.cover``
     - cover 16
     - 17 s
     - 24 s
   * - ``txd_l2_bank.ci``
     - bmc 20
     - 19 s
     - 23 s
   * - ``txd_l2_bank.cover``
     - cover 24
     - 96 s
     - 110 s
   * - ``txd_match_merge.ci``
     - bmc 10
     - 18 s
     - 19 s
   * - ``txd_match_merge.cover``
     - cover 12
     - 12 s
     - 11 s

The bounded tasks in CI still reach their covers. In the L2 bank, ``c_guard_park`` (a lookup that meets the fill of its line and is replayed) is reached in 11 cycles, ``c_replay_two`` (two requests in the replay queue) in 12, ``c_fill_many`` (a fill that answers two merged waiters) in 16 and ``c_replay_alloc`` (a replayed request that allocates an MSHR) in 18, within the 20 of the CI task. A 16-cycle gap can only be seen where it fits in the depth. The first request is taken 5 cycles after reset, after the walk of the 4 sets, so the 28 cycles of the ``prove`` task check the gap for traffic that stops within its first few cycles, and the CI task does not check it at all. One miss that arrives just before the stop already leaves a gap of 12 cycles. The L2 bank times are from separate runs at a load of about 35 on 8 cores, with 286, 26 and 130 seconds of CPU. In the match merge, a token that leaves while the next segment of its flow already holds records is reached 6 cycles after reset, and the token of a two-group segment after its records 8 cycles after reset, within the 10 of the CI task. The match merge proof grows steeply with depth: the twelfth cycle alone took more than 9 minutes. To show that the bounded CI tasks can fail, each was run once against a copy of its unit with one planted fault. An L2 bank that keeps the last waiter of each fill busy failed ``a_request_count`` at cycle 16, and a match merge whose head leaves without waiting for an empty group's position failed ``a_flow_order`` at cycle 8.

The environment of each proof is assumed, and asserted in the unit tests:

* ``txd_l2_bank``: a port does not reuse a tag before its answer, and a DRAM response names an MSHR whose read is out.
* ``txd_match_merge``: a segment starts only after every group of the flow's previous segment has reported its completion, with the next sequence number, and each thread sends its records in offset order with its marker last. Records fit in the pool. Fields that only pass through to the walkers are held at zero in the proof.

The scheduler proof holds the oldest-first bound fixed at a value of at most 2, so that a wait past the bound is reachable within the cover's depth. Its covers reach a wait past the bound, a fold, a refill into a slot in flight and a refill beside a pick of the same slot. A switch-out at a slot's 16th issue needs at least 96 cycles, beyond the cover's depth, so it is reached in simulation (``cluster_cap_fold``) and the cap itself is proved.

The Murphi models and their results are described in the Texoma-DFA protocol models document.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 41 deliberate test bugs, each a one-line fault except M38 and M42, which change adjacent lines. ``dv/mutants/draw.py`` drew 30 lines once, with a fixed seed, across the units in proportion to their logic and half of them in control logic, and picked each fault from a fixed list of operators. A row gives the old and the new text of its line, which never change, and the test that must fail with the fault in place. M38, M42, M43, M44 and M45 were written by hand, to show that the progress monitors fail when a thread is kept waiting (see Progress), and they do not count toward the 30. M02, M03 and M06 left the table when their lines were gone. The draw then topped up each unit to the share recorded at the first draw, from the lines of the RTL at the time, with a seed made from the table's seed and the unit's row count. The last top-up drew M46 from the match unit's present RTL, so 30 drawn rows stand, 15 of them in control logic. You top up a unit with ``python3 dv/mutants/draw.py UNIT --top-up``, and you must commit the new rows before you run them.

The table memory parity came after the first draw and has a draw of its own. ``python3 dv/mutants/draw.py parity --no-ci`` draws 6 lines (``--count`` gives another number), half of them in control logic, with the table's seed and operators. It draws from the lines of the parity files (the L2 and L1 banks, the L1, the hot-row table, the operand collector, the parity log, the reload queue and the commit sequencer) whose code contains ``par_``, ``parity``, ``inject``, ``reload`` or ``conv``, and it names each row's test by its file. These rows are M47 to M52, and they do not count toward the 30.

``make mutants`` applies every row to its own copy of the tree under ``build/mutants/``, checks that the copy still elaborates, and runs the row's test, which must first pass without the fault. A row is killed when its test fails. ``make mutants ROWS="M16 M24" J=2`` runs the named rows only. The last column marks the rows that are not expected to fail their test:

* ``equivalent: formal/mutant_mNN.eqy`` names an eqy proof that the fault cannot change the unit's ports. The row counts as equivalent only when eqy proves the design and the mutant equal within 30 minutes. A failed, undecided or timed-out proof fails the row.
* ``waived: REASON`` accepts a surviving fault for the reason given. At most two rows may be waived, and ``run.py`` refuses a table with more.

``make mutants-ci`` runs the rows of the units named on the table's ``# ci:`` line and the rows named on its ``# ci rows:`` line, and ``make ci`` runs it after the tests. A unit is named there once each of its rows is killed, proved equivalent or waived, and until then its killed rows are named one by one. All 11 units of the first draw are named, and so is the unit of the six parity rows, M47 to M52, which are all killed.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Result
     - Rows
     - Which
   * - Killed
     - 34
     - Every row not listed below
   * - Equivalent
     - 6
     - M10, M16, M23, M30, M32, M46
   * - Waived
     - 1
     - M05 (intake priority that the specification leaves open)

M33 makes the version manager take the L2 sweep as done in every cycle of it, so a retiring slot reads FREE and raises retire in the cycle after its sweep starts, about 2,000 cycles before its L2 lines are invalidated. The done pulse of that sweep then arrives with no sweep running. The row was waived while the sweep ended in the cycle after it started, before the valid bits moved into the tag RAMs. ``make mutants ROWS=M33 J=1`` killed it with ``top_retire`` (39 seconds). Each of the three retirements came 16 or 17 cycles after commit_done against at least 1,008, and the design's assertion failed at each of the stray done pulses. Without the fault every retirement came 2,054 to 2,061 cycles after commit_done. ``make mutants-ci ROWS=M33 J=1`` selects the row with the control unit's rows and killed it in the same way.

``make mutants ROWS="M42 M38" J=1`` killed M38 and M42 with ``top_ready_order`` (59 and 114 seconds) by the order check, each with one error and a log of about 7 KB. With M38, 28,951 of 86,875 pops were out of order and the worst passed over 20 earlier entries. With M42, 1,580 of 85,312 pops were out of order and the worst passed over 12. Both faults pass ``top_progress``, whose longest waits were 209 and 137 cycles with them, against 132 cycles without a fault. An earlier run of ``make mutants``, before the ready FIFO, killed M43 with ``top_starve_oldest`` (212 seconds) by the pop-to-issue check, with waits of 41 to 50 cycles against a limit of 38. ``make mutants ROWS=M45 MUTANT_BASELINE=build/test J=1`` killed M45 with ``top_starve_long`` (79 seconds) by the ready-wait check, taking the test's result without the fault from ``make test ONLY=top_starve_long``. A call of ``dv/mutants/run.py`` with ``--ci --rows M45 --keep``, the options of ``make mutants-ci ROWS=M45`` with the mutant's copy kept, selected the row and killed it in the same way, and its log gave the waits given in Progress. Before the ready FIFO, ``make mutants-ci ROWS=M44 J=2`` killed M44, then a slot without the cap, with ``top_starve_scarce`` (147 seconds, 285 seconds of CPU with the compile of the mutant's copy) by the stay-wait check, with a stayed thread that had not issued 4,141 cycles after its write-back. The test passed without the fault in the same run, with 250 seconds of CPU. Before M38 was added, ``make mutants-ci J=4 MUTANT_TIMEOUT=900`` passed on the shared machine in 12 minutes, with 23 rows killed, 5 equivalent and 2 waived. An earlier run with a ``MUTANT_TIMEOUT`` of 300 seconds, while about 30 jobs shared the eight cores, failed after 17 minutes: the baseline runs of ``cluster_random``, ``top_backpressure``, ``top_counters`` and ``top_regs`` took longer than the limit, so their seven rows did not run. The default is now 900 seconds.

``make mutants ROWS="M47 M48 M49 M50 M51 M52" J=2`` gave the following results for the parity rows, and ``make mutants-ci ROWS="M47 M50 M51 M52" J=2`` killed those four CI rows again.

.. list-table::
   :header-rows: 1
   :widths: 8 30 16 22 24

   * - Row
     - Line
     - Operator
     - Test
     - Result
   * - M47
     - ``rtl/ctrl/txd_commit_seq.sv:487``
     - eq-to-ne
     - ``ctrl_par_reload``
     - Killed by the control unit's assertion that no output is asserted in reset
   * - M48
     - ``rtl/cluster/txd_opcoll.sv:399``
     - flip-constant
     - ``cluster_table_parity``
     - Killed by the bench's check that a class entry is not asked for again before its reload is written
   * - M49
     - ``rtl/cluster/txd_l1_bank.sv:284``
     - invert-condition
     - ``cluster_l1_parity_busy``
     - Killed, a failed read with every MSHR busy parked on another line's MSHR, and a failed read that should join a conversion lost
   * - M50
     - ``rtl/l2/txd_l2_bank.sv:566``
     - drop-term
     - ``l2_par_data_merge``
     - Killed, the line loaded with an injected error passed its check and was read from DRAM once instead of twice
   * - M51
     - ``rtl/ctrl/txd_commit_seq.sv:492``
     - flip-constant
     - ``ctrl_par_reload``
     - Killed, the class writes of a commit were taken for reload writes
   * - M52
     - ``rtl/l2/txd_l2_bank.sv:476``
     - eq-to-ne
     - ``l2_par_data_merge``
     - Killed, the bank did not report the injection armed for it

M48 and M49 were first run against top tests, and survived them (M48 ``top_par_class``, ``top_par_flight`` and ``top_par_regs``, M49 ``top_par_l1``, ``top_par_flight`` and ``top_par_regs``), because the cluster testbench did not elaborate at the time. M48 keeps a lane's class reload request up after it is taken, so the cluster sends the same reload again until the entry is written. The class entries still end up correct. ``tb_cluster`` now fails a class reload request for an entry whose reload is still pending, and ``make mutants ROWS=M48 J=1`` killed M48 with ``cluster_table_parity`` (510 seconds), so M48 runs in ``make mutants-ci``.

M49 changes what happens when an L1 parity error cannot convert the line. A step whose error finds every MSHR busy is parked on the MSHR of the line's last fill instead of returning as a loser, and a step that should join a conversion already in progress returns as a loser instead. ``make mutants ROWS=M49 J=1`` killed it with ``cluster_l1_parity_busy`` (30 s). Each of that test's seven rounds stores an injected word into a line that the L2 has not been asked for, reads it in thin warps so that failed reads convert and join, and then reads it again while the L2 model holds its answers and one-byte misses hold every MSHR. In its run 22 injections were stored and read back, and of 40 failed L1 reads 15 converted, 11 joined, 7 lost after a dropped conversion and 7 were held with every MSHR busy. The cluster testbench checks each failed read of every test against a model of the stored parity and against the order of the specification's rules (join, lose after a drop, hold when no MSHR is free, lose to a lower bank's conversion, convert), and the cycle's L1 parity report against the model, so ``cluster_l1_parity`` now kills M49 too, through its joins. The parity unit is named on the ``# ci:`` line, so M49 runs in ``make mutants-ci``.

The ingress and payload buffer rows are caught by the unit tests of ``dv/unit/ingress``: M21 by ``ingress_same_set``, M22 by ``ingress_basic`` and M24 by ``pb_row_ends``. In M24 a window that ends exactly at a row end also claims the next row's bank, so it waits for, or blocks, a requester of that bank. The testbench catches it because a window may be refused only for a bank that it needs.

Each proof compares the design and the mutant at the ports of the unit named below. The times are wall times from the passing ``make mutants-ci`` run, and that of M46 from ``make mutants ROWS=M46 J=2`` at a load of about 13 on the 8 cores.

.. list-table::
   :header-rows: 1
   :widths: 8 20 62 10

   * - Row
     - Unit
     - Why the ports cannot change
     - Time
   * - M10
     - ``txd_mshr``
     - A wake flag left set by reset clears in the next cycle, because no waiter remains and the transition pipeline never allocates in the cycle after reset
     - 135 s
   * - M16
     - ``txd_fcm_start``
     - The thread count of a segment that is not scanned is never read, because such a segment never enters the create stage
     - 103 s
   * - M23
     - ``txd_ingress_pft``
     - A set bank read in every cycle changes only read data that is not used, because each path uses its bank's word only in the cycle after its own read
     - 36 s
   * - M30
     - ``txd_axi_master``
     - The search for a free reserved tag also tests one bit past the tag vector, and a hit there gives tag 0, which is also the result when no tag is found
     - 184 s
   * - M32
     - ``txd_match_follow``
     - The narrower cast of the spill increment keeps its value
     - 7 s
   * - M46
     - ``txd_match_walk``
     - The chain index is all ones instead of zero only when a walk starts with no open chain of its flow. The new walker then takes a predecessor that it never reads, because its wait flag stays clear
     - 161 s

Two kinds of proof are used. Where the fault is combinational (M30, M32), the wrappers (RAMs, FIFOs and pipeline registers) are the same on both sides, so they are boxed and compared at their pins, and SAT induction sees only the unit's own logic. M30 also keeps each wide data path, and each sixteen entries of its read tag table, in one partition. Before the wrappers were boxed, it took about 15 minutes.

Where the fault reaches registers that are read only under a valid bit (M10, M16, M23, M46), induction from free states cannot show that the difference stays unread. These proofs start both sides from the same all-zero state with the reset input free, so registers without a reset start equal on both sides, and they search for an invariant with PDR, after ABC's two-step register correspondence for M16 and M23. Only the nets that differ are left unmatched:

* M10 leaves the MSHR block's own nets unmatched, and a wrapper (``formal/mutant_m10_env.sv``) resets the block in the first cycle.
* M16 leaves unmatched the thread count and scan bits of the binding and announce stages, the create stage's count and its valid flag, with the FIFOs boxed and two clusters of two lanes.
* M46 leaves unmatched the chain index, its valid flag and the walkers' predecessor registers, with the arbiters, the request register and the line buffer boxed, so that the wait flags and the predecessors they guard sit in one partition.
* M23 compares only the ports. Its set RAMs cannot be boxed, because the fault changes their read enables, so every RAM stays in as flops, with a pending-flow table of eight sets of two ways, 2-bit flow IDs and four segments, which ``formal/mutant_m23_sizes.sed`` sets on top of the formal sizes. The same proof with four ways, 4-bit flow IDs and 16 segments also passed, in 8.5 minutes.

Since the lane balance went into the create stage, the M16 proof has a second strategy for the lowest bit of each lane group's best key in the balance search. At two lanes that bit has no driver on either side, and with x-propagation off the proof took it as two free values that disagree. The second strategy proves the partitions of that bit with x-propagation on (bounded, depth 2), while every other partition keeps the proof above.

The M16, M23 and M46 proof files were also run on faults that do change the ports (a thread count one short, a set bank that is never read by a finish, and a chain index held at walker 3), and each failed as it should. The M46 proof failed on the wait and successor flags.
