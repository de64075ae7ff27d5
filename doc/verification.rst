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
     - The equivalence check of each unit of the reduced build against its RTL, and the top-level tests of ``GATE_TESTS`` on the netlist from unknown values
     - no

A test passes when the simulator exits with 0 and the test prints ``TEST PASSED``. A failed assertion, an ``$error``, a ``TEST FAILED`` line, a missing ``TEST PASSED`` line or a time-out fails it. Tests listed in ``dv/known_failing.list`` still run, and their failures are reported without failing the run.

``make ci`` runs every target marked for CI above. It makes the test cases first, and then starts lint, elaboration, ``make formal-ci``, the tests and ``make coverage-ci`` side by side, with the coverage runs three at a time. The mutants of ``make mutants-ci`` follow the tests and take each test's result without a fault from that run instead of simulating it again. ``dv/run_tests.py`` starts the longest test of every build first, so that the other tests of the build reuse its image, and then the others longest first. It takes the order from the CPU times in ``dv/test_times.tsv``, and a test without a time there starts first. It writes the CPU time of every test it runs to ``build/test/times.tsv``, which is copied to ``dv/test_times.tsv`` after a whole run of ``make test``. Until that file is committed, the tests start in the order of their lists. ``.ci/run`` checks the tools, calls ``make ci`` and ends with the closing line of every part and the run's wall and CPU time.

``.ci/run`` was last timed from a fresh clone with an empty ``HOME`` on the shared 8-core machine, with a load average of 40 to 60 from other jobs, and it was stopped before the coverage runs had finished. In that run the 13 runs of ``make formal-ci`` passed, the longest with 49 seconds of CPU (``txd_mshr.prove``, 536 seconds of wall time). ``make test`` ran its 214 tests in 1,944 seconds with 5,202 seconds of CPU (210 passed, 0 failed and the 4 listed tests failed as listed), the longest being ``la_progress`` with 222 seconds of CPU. ``make mutants-ci`` then took every test result without a fault from that run, and before the run was stopped 23 rows were killed, 3 proved equivalent and 2 waived, with the proofs of M10 and M30 still running. On an idle machine the tests would need at least 650 seconds on 8 cores, their CPU time divided by 8. Scheduled from ``dv/test_times.tsv``, longest first, they fill the 8 cores to within a second of that bound, against 779 seconds in the order of their lists, by a count of the recorded times that leaves out compile waits. The time of a whole CI run on an idle machine was not measured.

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

``make gate`` checks the netlist of the reduced build of ``syn/layout.f`` (one cluster of 8 lanes, a 128 KiB L2, 256 pages and 256 contexts). Each unit of the top is synthesized alone and the top around them, and the netlists are joined in ``build/gate/txd_inline_top.v``. The equivalence checker proves each unit's netlist equal to its RTL, and the top's glue of about 160 cells between the units is not checked. The tests ``gate_smoke``, ``gate_table_err`` and ``gate_version`` of ``dv/gate/full.list`` then run on the joined netlist, with the platform's cell models and the macro models of ``rtl/lib/macros``. The testbench needs only the sizes of ``syn/layout_sizes.f`` to run at 8 lanes. Every flop of the netlist starts at x. ``dv/gate/txd_gate_known.sv`` is bound into the top and fails the run if a valid, ready or interrupt output is unknown at any edge after the first one in reset. The ``gate_rtl_*`` runs of the same list check the testbench and that check on the RTL at the same size.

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
     - A whole cluster against a step function: every byte of every thread stepped once and in order, accepts, final states, thresholds, the oldest-first fallback, windows across rows and pages, utilization with L1-resident tables. A model of the warp slots, kept from formations, picks, write-backs, folds and refills, checks every pick's lanes and entries, that every pop is a formation of all ready lanes or exactly the refill of the free lanes of the slot written back in the cycle before, that the fullest ready slot issues unless the fallback picks, that a ready slot issues within the oldest-first bound plus 24 cycles, that a slot switches out at the write-back of its 16th issue, and that a fold moves exactly the stayed threads whose lanes are free in a target at least as full, not in write-back and with issues left. ``cluster_fold``, ``cluster_fullest``, ``cluster_cap_fold``, ``cluster_fold_flight`` and ``cluster_starve`` require a fold, a pick that passes over a thinner ready slot, a capped switch-out of a slot that took a fold, a fold into a slot in flight, and a slot starved past the bound. ``cluster_refill`` requires a refill and a refill into a slot in flight. ``cluster_hot_live`` runs the tables of ``cluster_hot_util`` with at most 195 resident threads, about as many as one cluster holds at full size, and claims no figure
   * - ``dv/unit/fcm_ctx``
     - Flow context manager against a context model: hit, eviction and refetch, pinned sets, out-of-order returns, read and write errors, thread-creation rate
   * - ``dv/unit/ingress``
     - Ingress against a packet model (``tb_ingress``): rows, pages and links of every packet, descriptors at the start and on read-back, flow order and the segment lock, full table sets, malformed and zero-length packets. Payload buffer against a byte image (``tb_payload_buf``): window and row data at exactly three cycles, no bank granted twice, no window refused for a bank it does not need, the stream hold. Early page freeing against segment and thread models (``tb_page_free``): each page freed in chain order and only once every group of its segment's mask has passed it, pages up to the lowest position free after every quiet spell, a segment without threads freed to its tail, threads that end early, the descriptor freed only after its release and every thread end, and every page and descriptor free when idle. Links of freed pages are rewritten as the pages are reused, so a second walk of a chain would be seen.
   * - ``dv/unit/l2``
     - L2 against a DRAM image: merging across ports, out-of-order fills, error fills, sweeps during traffic, full MSHRs, miss counts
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

The target fails when a run fails, when the data cannot be merged or read, when an RTL file of either shipped build that holds an always block has no data, when an exclusion matches no source line, when a cover point is not reached, or when lines or branches are below 90%. The two tops hold only instances, and Verilator places no point in them. The models of the RAM macros are left out of the file check, because the macro sizes that a build uses depend on its array sizes. ``make ci`` runs it as ``make coverage-ci`` over the shorter list ``dv/coverage/ci.list``, whose runs take a few minutes each in Verilator, beside the tests and three runs at a time. The long top-level runs of ``tests.list`` (up to 17 minutes each in Verilator) are left to ``make coverage``. ``make coverage-ci`` passes while ``coverage`` is listed in ``dv/known_failing.list`` and prints the listed reason after the report. A report that cannot be made and an exclusion that matches nothing fail it even then.

A source line counts as reached when any block that holds it is reached, and a branch when any instance in any run takes it.

Verilator builds the transition pipeline's testbench (``dv/unit/xpipe``) with ``--unroll-count 1 --unroll-stmts 1``, which ``dv/coverage/run.py`` adds for that testbench alone. With its default limits Verilator unrolls the lane and bank loops of the testbench's checking functions, which are then inlined at every call, and it ran out of memory in its front end. Its lint stage alone grew past 3 GB and did not finish in 400 seconds, while the design without the testbench took 21 seconds. With the loops kept as loops the lint stage takes 52 seconds and 125 MB. The option only changes how loops are compiled, and the RTL's points of that build are merged by source line like those of every other build.

Assertion waivers
~~~~~~~~~~~~~~~~~

Verilator 5.052 gets ``$past`` and ``$stable`` wrong inside generate loops. It keeps one history register for each distinct expression of a module and loads it from the first generate scope that names it. Every later iteration of the loop, and every other loop that uses a net of the same name, compares its own value with that history. The checks below therefore fail in Verilator although their properties hold, and they pass in the simulator on the same tests.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Assertion
     - Module
     - History that Verilator uses
   * - ``a_count_step``
     - ``txd_counters``
     - Statistics counter 0
   * - ``a_cluster_count_step``
     - ``txd_counters``
     - Statistics counter 0, because its nets are also named ``count`` and ``step``
   * - ``a_rd_resp_stable``
     - ``txd_axi_master``
     - Read response 0
   * - ``a_req_stable``
     - ``txd_win_fetch``
     - Window port 0
   * - ``a_win_req_stable``
     - ``txd_payload_buf``
     - Window port 0
   * - ``a_result_latency``
     - ``txd_xpipe``
     - The entry issued on lane 0
   * - ``a_slot_frozen``
     - ``txd_ctrl_regs``
     - Version slot 0

``dv/coverage/past_in_generate.sv`` shows the fault in a few lines. Four counters with different steps are checked with ``$past``, against registers kept by hand, and with ``$past`` again in a second loop that visits them in reverse order through nets of the same names. In the simulator every check passes. In Verilator the ``$past`` checks fail in every cycle except those that happen to look at counter 0, and the hand-kept check never fails. To repeat it, run::

   verilator --binary --timing --assert --top-module past_in_generate dv/coverage/past_in_generate.sv
   obj_dir/Vpast_in_generate +verilator+error+limit+1000

The generated C++ of the ``tb_top`` coverage build shows the same sharing. For example, the history register of ``a_rd_resp_stable`` is loaded from ``resp_r[0]`` and compared with ``resp_r[k]`` for every response ``k``, and ``a_cluster_count_step`` reads the registers that hold ``count_r[0]`` and ``inc_r[0]`` of the statistics counters. A testbench race was ruled out first, because the testbench drives every ready and response signal involved with nonblocking assignments on the clock edge. In the earlier runs no failure of ``a_rd_resp_stable``, ``a_req_stable``, ``a_win_req_stable``, ``a_result_latency``, ``a_slot_frozen`` or ``a_count_step`` came from the first iteration of its loop.

The checks are listed in ``dv/coverage/assert_waivers.tsv`` with their reasons. A line of kind ``after-first`` sets aside a failure only when it comes from a generate iteration other than the first (a scope ``g_name[N]`` with ``N`` above 0 between the check and its module instance), so the first iteration, whose history Verilator loads correctly, is still checked. A line of kind ``all`` sets aside every failure of the check. Waived failures are counted in the output, and any other assertion failure or error fails the run. The coverage runs are started with a high error limit so that the waived failures do not end them. ``run.py --report-only`` judges the finished runs again from their logs and exit codes, so that a change to the waivers needs no rerun.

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

The last whole measurement ran 36 tests of the list on a shared machine, and every one passed in Verilator with the waivers above: the unit tests of ``dv/unit/lib``, ``match``, ``fcm_ctx``, ``l2``, ``dma`` and ``cluster``, 19 tests on the inline top and ``top_ctx_evict`` on the 64-context build. Over the RTL files that they reach, 97.2% of the lines (2,086 of 2,145) and 94.6% of the branches (1,251 of 1,322) were reached, with 7 of the 9 cover points. The weakest file was ``txd_ctrl_regs.sv`` (79.6% of lines, 57.8% of branches).

Since then the list has gained ``top_regs_access``, eleven runs on the lookaside top (ten short ring and error tests and ``la_cov_random``, 30 segments of random traffic with errors on the DMA master), and the unit tests of the payload buffer, the ingress and the transition pipeline. The window points were moved to the payload buffer, as described above. These additions were measured only in part, on a machine shared with about 50 other jobs, where the Verilator builds of ``tb_top`` and ``tb_lookaside`` did not finish within an hour and were stopped. The runs that finished all passed: ``pb_windows``, ``pb_row_ends``, ``pb_random``, ``ingress_basic``, ``ingress_random``, ``xpipe_random``, ``xpipe_conflict`` and the three DMA tests. ``pb_windows``, ``pb_row_ends`` and ``pb_random`` reach ``cp_window_crosses_row`` and ``cp_window_crosses_page`` (16,784 and 6,983 times). ``tb_xpipe`` built in 92 seconds of CPU, and in ``xpipe_random`` and ``xpipe_conflict`` the waiver of ``a_result_latency`` set aside 235,837 failures of lanes 1 to 31. The whole list has not been run together since, so ``coverage`` stays in ``dv/known_failing.list``.

``dv/coverage/run.py`` fails the target when an RTL file with an always block in either shipped build has no data, so the figure can no longer leave out the lookaside egress, the DMA or any other unit of one top. ``dv/coverage/ci.list`` has no lookaside run and misses the cover points that only the long top-level runs reach, so ``make coverage-ci`` passes only while ``coverage`` is listed.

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

Target tests
------------

The targets are measured at full size (four clusters of 32 lanes, 1 MiB of L2, 8,192 contexts and 2,048 pages) on both variants by the tests of ``dv/top/txd_test_perf.svh``, which read the statistics counters over AXI4-Lite at the edges of the window. ``top_throughput``, ``top_utilization`` and ``top_utilization_mix`` in ``dv/top/test.list`` shorten the warm-up to 2,000 cycles and the window to 3,000, so their figures are taken while the block still fills and claim nothing. The full-length runs, 20,000 cycles of warm-up and a 100,000-cycle window, are listed in ``dv/top/full.list`` for the inline top and in ``dv/lookaside/full.list`` for the lookaside top. They run only when named (``make test ONLY=la_throughput_full TEST_TIMEOUT=3600``) and take 15 to 20 minutes each. A target is claimed only from them.

The traffic and memory are those of the Performance conditions section of the specification. The generator draws each segment's flow from 2,048 flows and its length evenly from 64 to 1,500 bytes, and plants whole rule strings so that the planted bytes stay at 1% of all bytes made. A segment takes as many strings as the bytes owed so far cover, and one more with a chance in proportion to what remains, and its strings never overlap. The throughput groups are built by ``dv/tests/dfa_build.py`` from 960 content rules each (``dv/tests/cases/throughput.json``), and the builder refuses a group outside 31,000 to 34,000 states. At the end of the window each test prints the traffic made in it and fails when the planted bytes lie outside 0.9% to 1.1% of the window's bytes, when a segment lies outside 64 to 1,500 bytes, when the flows of the window are fewer than 95% of those expected from 2,048, or, for the throughput tests, when a group's state count in ``groups.txt`` lies outside the range.

Monitors bound through the full-size file lists (``dv/top/txd_acct_*.sv``) account for the window, and the test prints their figures below the counters:

* the 128 issue slots of a cycle, split into lanes that stepped, missed in L1 or lost a bank conflict, lanes that the issued warp left empty, and the lanes of clusters that issued no warp. An empty lane is charged to the best state among its thread entries, in this order: ready but not in the warp, in another warp, parked on a miss, waiting for its window, finished but not yet freed, and no thread.
* the useful steps from issued lanes and from wakes, and the mean cycles between two steps of one thread.
* the resident and ready threads per lane, as the mean over all lanes and the lowest and highest lane means.
* L1, hot-row and L2 hits and misses and DRAM lines per useful step. A line that the L2 answers after a DRAM read of it arrived counts as an L2 miss.
* the mean number of L1 MSHRs that wait for their line, and the time from an L1 miss to the wake of its thread, split for L2 hits and DRAM reads into the wait for the L2 request, the time in the L2 and DRAM, and the time from the fill to the wake.
* the payload pages that are being written, pending behind a segment of the same flow, waiting for a thread, scanning, scanned and waiting for release, and free.

Every target test fails when no segment is completed (a packet released on the inline top, a segment record written on the lookaside top) for 20,000 cycles while segments are in the block, from the start of the traffic to the end of the window.

``la_record_gap`` in ``dv/lookaside/full.list`` runs on one cluster and is also run by name. Its first segment plants a 328-byte literal whose rows no cache holds yet, so that segment takes one DRAM read per byte, and 240 short segments of other flows follow it. It fails unless every other segment has completed at least 20,000 cycles before that first one, because records of different flows have no order between them.

Both variants scan the same tables and the same traffic, and report the same figures. On the lookaside top the traffic is posted as descriptors to rings of 1,024 entries. The host memory model answers reads after 200 cycles at one beat a cycle with no stalls, the host returns completion entries every 16 records, and half of the payloads start at a random byte offset. There the payload held is counted from the DMA read of a payload line to the write of its segment record.

.. list-table:: Target figures, 100,000-cycle window at full size
   :header-rows: 1
   :widths: 28 44 28

   * - Test
     - Measured
     - Target
   * - ``top_throughput_full``
     - 50.38 useful steps per cycle (80.6 Gb/s)
     - 62.5 (100 Gb/s)
   * - ``la_throughput_full``
     - 50.42 useful steps per cycle (80.7 Gb/s)
     - 62.5 (100 Gb/s)
   * - ``top_utilization_full``
     - 62.2% of issue slots useful with warp packing, 65.4% of lanes issued, with the earlier traffic
     - 70%
   * - ``la_utilization_full``
     - 57.4% of issue slots useful, with the earlier traffic
     - 70%
   * - ``top_utilization_mix_full``
     - 61.2% with 8 groups mixed
     - 70%
   * - ``la_utilization_mix_full``
     - 57.3% with 8 groups mixed
     - 70%

Progress is measured by monitors bound to the ports of every lane queue and warp scheduler (``dv/top/txd_ready_wait_mon.sv`` and ``dv/top/txd_issue_mon.sv``, in the file lists ``dv/top/files_full.f``, ``dv/lookaside/files_full.f``, ``dv/top/files_progress.f`` and ``dv/lookaside/files_progress.f``). A wait starts in the cycle a thread enters its lane's ready FIFO, as a loser, from a switched-out slot, on a wake-up or with a new window, and ends in the first cycle its lane issues it from a warp slot. A wait over 4,096 cycles fails the test, and so does a wait that is still open after 4,096 cycles. The lane monitors also count the resident threads of each lane from its thread creations and credit returns. The scheduler's pick output also offers a few lanes whose thread has already left the slot and does not issue. Such offers close no wait, and the issues that the monitors count must stay within 2% of CNT[5]. Each progress test prints the longest and mean wait, a histogram of the waits in powers of two, and the share of lane-cycles with at least 24 resident threads.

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
   * - ``top_starve``
     - ``test.list``
     - One cluster under a sustained load of L1-resident tables with a switch threshold of one lane and the oldest-first bound at 65,535, so that a thin slot loses to fuller ones. It passes only if the monitors flag a ready thread waiting over 4,096 cycles
   * - ``top_starve_reset``
     - ``test.list``
     - The same load at the reset bound of 256 cycles. It passes only if no wait is over 4,096 cycles

In the last runs (``make test ONLY="top_progress la_progress top_starve top_starve_reset"``), every lane of ``top_progress`` and ``la_progress`` held 32 threads through the whole window, and the longest wait was 506 cycles on both tops (mean 316 and 320 cycles). ``top_starve_reset`` saw at most 506 cycles as well. So did ``top_starve``, which therefore fails and is listed in ``dv/known_failing.list``: the scheduler issues the ready slots in round-robin order and prefers no fuller slot, so a slot cannot be starved and the oldest-first bound has no effect on the waits.

``top_progress_full`` and ``la_progress_full`` have not yet been run to the end with this load, so no full-size figure is given here.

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
     - Between two bounds, summed over the banks. A cycle in which a request waits at a bank's input counts for certain when the bank's DRAM port shows 16 line reads in flight or offered, whatever the request's tag lookup finds. It counts at most when the bank holds 16 lines that were asked for and not yet answered, because an MSHR is held only for such a line. A line stays open for 2 cycles after its last answer, since its MSHR may free a cycle later. Every request that a bank takes must be answered
   * - CNT[26]
     - Between two bounds. A cycle counts for certain when a read is offered at the master's L2 or context request ports and the reads on the AXI port fill every tag that it may use: 120 for an L2 read, where context reads beyond 8 also take shared tags, and 128 for a context read. A read on the AXI port holds its tag from ARVALID until its read data, because a tag is taken before ARVALID and freed after the data. A cycle counts at most when a read is offered, or taken and not yet issued, while the reads taken and not yet handed back to their requester (or handed back in the last 2 cycles) could fill those tags. More than 120 L2 reads on the AXI port at once fail the test
   * - CNT[28]
     - Two reads. Each returns the cycles since reset at its address handshake (measured: no lag, the data follows 3 cycles later), so their difference equals the cycles between the handshakes
   * - CNT[4] to CNT[8], CNT[19], CNT[24], CNT[27]
     - The sum of their cluster counters. The CCNT words of a cluster that the build does not have read 0

``top_counters_hot`` and ``la_counters_hot`` run the one-cluster build on L1-resident tables whose groups name a hot state, under output backpressure or a slow host that holds the completion ring of 16 entries full. On the lookaside top the hot test also fails if the ring is never full while the egress has a record to write.

``top_counters_stall`` runs the full-size build, and ``la_counters_stall`` the one-cluster build with a context cache of 64 entries, under a slow receiver. Both first send one segment on each of their old flows (384 at full size, 32 on one cluster) that walks the first 24 bytes of a match string of the 32K-state case, while DRAM reads take 100 cycles. The DRAM is then slowed to 1,000 cycles at full size (400 on one cluster) with up to 50 cycles of jitter. Each following segment carries 10 short walks, each made of the first 4 to 24 bytes of a match string and one last byte. A walk finds its path in the L2, and the test picks its last byte from the reference model's tables so that the last step reads a line that no walk has read before. The walks alternate between match strings of group 0 and group 1, so the threads of both groups, which sit on different clusters, keep every L1's MSHRs busy with L2 misses. Every other segment opens a new flow without flow_start, so that the context manager keeps 16 context reads in flight beside the table reads. The tests print the DRAM reads in flight every 1,000 cycles.

Each counter test fails when a counter that it aims at stays at 0: output held, no ready warp, hot-row hits and the useful steps and windows of every cluster in every test, L1 misses and MSHR refusals in the stall tests, and L2 MSHRs full and read tags exhausted at full size. At full size the L2 reads on the AXI port peak at 113, held back by the banks that fill first, so the 120 L2 reads that would exhaust the shared tags alone are never reached. The tags are exhausted in the cycles in which 16 context reads are out beside 112 or more L2 reads (CNT[26] reads 226, between the bounds of 195 and 403).

On the shared machine they were measured on, two at a time, ``top_counters_hot`` ran for 100 s, ``la_counters_hot`` and ``la_counters_stall`` for about 90 s each, and ``top_counters_stall``, which simulates about 55,000 cycles at full size, for about 4 minutes. The failures that these tests find are listed in ``dv/known_failing.list``.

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
     - Lane queue of 4 entries: every state move is applied once and only from a legal state, no entry is lost or duplicated (live and queued counts), a pop takes a ready entry, a ready or fetching entry is passed over at most 3 times, and a credit returns only for an ending entry that holds no pool entry or marker
     - prove, PDR; cover 24
     - 168 s; 33 s
     - both
   * - ``txd_mshr``
     - Transition pipeline with 2 lanes, 2 L1 banks and 4 MSHRs: one pending MSHR per line and slot, every parked thread in exactly one waiter list or wake register, and a watched waiter woken with its line's word within 4 wake opportunities. The L1 data RAM and the address stage's registers are cut free. The ``wide`` task proves the same with 4 lanes.
     - prove, k-induction 8; wide, k-induction 8; cover 16
     - 31 s; 74 s; 61 s
     - prove and cover
   * - ``txd_warp_sched``
     - Warp scheduler with 8 slots, and with 6 slots in CI, at an oldest-first bound of at most 2: a ready slot waits at most the bound plus 3 cycles for every slot, a slot issues at most 16 times and switches out at the write-back of the 16th, folded threads never issue with the target's step in flight and the target is not switched out before they issue, a refill takes only free lanes of the slot written back in the cycle before, with two issues left and never beside a formation or a fold into that slot, every pop is a formation or a refill, a warp is formed whenever a slot is empty and a lane has waited past the bound, only ready slots issue, a slot has at most one warp in flight, and a warp forms only in an empty slot
     - prove, k-induction 14, k-induction 12 in CI; cover 24
     - 213 s, 25 s; 22 s
     - k-induction 12 and cover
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
     - L2 bank with 2 MSHRs, 4 waiters and 4 sets: every answer goes to a request that is waiting for one, the requests held in the stages and waiter lists always equal those accepted and not answered, each MSHR sends exactly one DRAM read per allocation and is owned by exactly one of its read, the DRAM and the fill, and each fill answers exactly the waiters merged into its MSHR. The data RAM and the fill data are cut free, and only two tag bits and 64 lines are used.
     - bmc 24, bmc 16 in CI; cover 24
     - 442 s, 58 s; 55 s
     - bmc 16 and cover
   * - ``txd_match_merge``
     - Match merge with 4 contexts, 2 segment descriptors and 2 groups: the items of a flow leave in key order, a segment's token leaves after every record of the segment and ahead of every record of the next one, no record leaves twice, the last record of a finished segment carries the token, and every accept record starts a walk
     - bmc 11, bmc 10 in CI; cover 12
     - 121 s, 82 s; 48 s
     - bmc 10 and cover

The times are wall-clock times from one run of ``make formal``, three runs at a time, on a machine shared with other jobs (load about 30 on 8 cores), so an idle machine is faster. The times of the ``ci`` tasks, of the ``txd_mshr`` and ``txd_match_merge`` covers and of the ``txd_match_merge`` bounded proof are from separate runs on the same machine. Those two covers write no VCD traces, because writing them took longer than the search. ``make formal-ci`` runs the tasks marked as in CI, three at a time. Each must pass within 180 seconds of CPU time, as sby reports it, and within 900 seconds of wall time, which only stops a run that hangs, because the wall time of a run on a shared machine depends on the other jobs. It fails on either limit and on any result other than a pass. The three ``txd_warp_sched`` times are from separate runs, one task at a time, at a load of about 70. The 8-slot ``txd_warp_sched`` proof takes about 4 minutes, so it runs only in ``make formal``, and its 6-slot ``ci`` task runs in ``make formal-ci``. The ``txd_mshr`` proofs were timed again on an idle machine: the 2-lane proof took 31 seconds (37 seconds of CPU) and the 4-lane ``wide`` task 74 seconds, both unbounded by k-induction at depth 8. With about 40 other jobs on the 8 cores they took 54 and 70 seconds of CPU in 14 minutes, so the earlier times were set by the machine's load. The 2-lane proof therefore runs in ``make formal-ci`` and the 4-lane one in ``make formal`` only.

The bounded tasks in CI still reach their covers. In the L2 bank, ``c_fill_many`` (a fill that answers two merged waiters) is reached in 11 cycles, within the 16 of the CI task. In the match merge, a token that leaves while the next segment of its flow already holds records is reached 6 cycles after reset, and the token of a two-group segment after its records 8 cycles after reset, within the 10 of the CI task. The match merge proof grows steeply with depth: the twelfth cycle alone took more than 9 minutes. To show that the bounded CI tasks can fail, each was run once against a copy of its unit with one planted fault. An L2 bank that keeps the last waiter of each fill busy failed ``a_request_count`` at cycle 11, and a match merge whose head leaves without waiting for an empty group's position failed ``a_flow_order`` at cycle 8.

The environment of each proof is assumed, and asserted in the unit tests:

* ``txd_l2_bank``: a port does not reuse a tag before its answer, and a DRAM response names an MSHR whose read is out.
* ``txd_match_merge``: a segment starts only after every group of the flow's previous segment has reported its completion, with the next sequence number, and each thread sends its records in offset order with its marker last. Records fit in the pool. Fields that only pass through to the walkers are held at zero in the proof.

The scheduler proof holds the oldest-first bound fixed at a value of at most 2, so that a wait past the bound is reachable within the cover's depth. Its covers reach a wait past the bound, a fold, a refill into a slot in flight and a refill beside a pick of the same slot. A switch-out at a slot's 16th issue needs at least 96 cycles, beyond the cover's depth, so it is reached in simulation (``cluster_cap_fold``) and the cap itself is proved.

The Murphi models and their results are described in the Texoma-DFA protocol models document.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 30 one-line faults. ``dv/mutants/draw.py`` drew their lines once, with a fixed seed, across the units in proportion to their logic and half of them in control logic, and picked each fault from a fixed list of operators. A row gives the old and the new text of its line, which never change, and the test that must fail with the fault in place.

``make mutants`` applies every row to its own copy of the tree under ``build/mutants/``, checks that the copy still elaborates, and runs the row's test, which must first pass without the fault. A row is killed when its test fails. ``make mutants ROWS="M16 M24" J=2`` runs the named rows only. The last column marks the rows that are not expected to fail their test:

* ``equivalent: formal/mutant_mNN.eqy`` names an eqy proof that the fault cannot change the unit's ports. The row counts as equivalent only when eqy proves the design and the mutant equal within 30 minutes. A failed, undecided or timed-out proof fails the row.
* ``waived: REASON`` accepts a surviving fault for the reason given. At most two rows may be waived, and ``run.py`` refuses a table with more.

``make mutants-ci`` runs the rows of the units named on the table's ``# ci:`` line, and ``make ci`` runs it after the tests. A unit is named there once each of its rows is killed, proved equivalent or waived. All 11 units are named.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Result
     - Rows
     - Which
   * - Killed
     - 23
     - Every row not listed below
   * - Equivalent
     - 5
     - M10, M16, M23, M30, M32
   * - Waived
     - 2
     - M05 (intake priority that the specification leaves open), M33 (the cycle in which a retiring slot reads FREE)
   * - Surviving
     - 0
     -

``make mutants-ci J=4 MUTANT_TIMEOUT=900`` passed on the shared machine in 12 minutes, with 23 rows killed, 5 equivalent and 2 waived. An earlier run with a ``MUTANT_TIMEOUT`` of 300 seconds, while about 30 jobs shared the eight cores, failed after 17 minutes: the baseline runs of ``cluster_random``, ``top_backpressure``, ``top_counters`` and ``top_regs`` took longer than the limit, so their seven rows did not run. The default is now 900 seconds.

The ingress and payload buffer rows are caught by the unit tests of ``dv/unit/ingress``: M21 by ``ingress_same_set``, M22 by ``ingress_basic`` and M24 by ``pb_row_ends``. In M24 a window that ends exactly at a row end also claims the next row's bank, so it waits for, or blocks, a requester of that bank. The testbench catches it because a window may be refused only for a bank that it needs.

Each proof compares the design and the mutant at the ports of the unit named below. The times are wall times from the passing ``make mutants-ci`` run.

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

Two kinds of proof are used. Where the fault is combinational (M30, M32), the wrappers (RAMs, FIFOs and pipeline registers) are the same on both sides, so they are boxed and compared at their pins, and SAT induction sees only the unit's own logic. M30 also keeps each wide data path, and each sixteen entries of its read tag table, in one partition. Before the wrappers were boxed, it took about 15 minutes.

Where the fault reaches registers that are read only under a valid bit (M10, M16, M23), induction from free states cannot show that the difference stays unread. These proofs start both sides from the same all-zero state with the reset input free, so registers without a reset start equal on both sides, and they search for an invariant with PDR, after ABC's two-step register correspondence for M16 and M23. Only the nets that differ are left unmatched:

* M10 leaves the MSHR block's own nets unmatched, and a wrapper (``formal/mutant_m10_env.sv``) resets the block in the first cycle.
* M16 leaves unmatched the thread count and scan bits of the binding and announce stages, the create stage's count and its valid flag, with the FIFOs boxed and two clusters of two lanes.
* M23 compares only the ports. Its set RAMs cannot be boxed, because the fault changes their read enables, so every RAM stays in as flops, with a pending-flow table of eight sets of two ways, 2-bit flow IDs and four segments, which ``formal/mutant_m23_sizes.sed`` sets on top of the formal sizes. The same proof with four ways, 4-bit flow IDs and 16 segments also passed, in 8.5 minutes.

The M16 and M23 proof files were also run on faults that do change the ports (a thread count one short, and a set bank that is never read by a finish), and both failed as they should.
