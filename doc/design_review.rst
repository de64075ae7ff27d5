Design review
=============

The architecture was reviewed before any design work by reviewers who had no part in it and got only the requirements and the plan. Each finding below is a failing case that they worked through the plan. The table gives the fix now in the design and the test or run that covers it. A case that was raised by reading the plan again later is listed after the first round.

First round
-----------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Lanes that lose a bank conflict or miss throw their window away, so a cluster gets about 6 bytes per 16-byte fetch and two fetch ports cap the chip near 48 useful steps per cycle.
     - high
     - Each thread entry keeps its own window and pages, and a window is fetched only when used up. The default switch threshold is high so slots re-form often.
     - ``cluster_utilization`` measures lane utilization with the windows kept per thread; a check of one fetch per 16 steps is not yet written
   * - DR-2
     - Segment N finishes scanning but its match-list walk misses in the L2, and a 1-byte segment N+1 of the same flow finishes with no events and is released first.
     - high
     - The match unit emits a done token behind the last event of each segment, and the egress releases a packet only on its token.
     - ``top_dr2``, ``match_directed``
   * - DR-3
     - A window at offset 250 spans two pages, but the thread kept only the first page, so later bytes are read from the wrong page.
     - high
     - The thread entry keeps its current and next page, the link is read one stage ahead, and row r of page p is in bank (4p + r) mod 16.
     - ``top_dr3``, ``cluster_long_pages``
   * - DR-4
     - Segment N's completion markers are still in the match unit when N+1 starts, and group 1's event at offset 10 of N+1 leaves before group 0's parked event at offset 3 of N.
     - high
     - A segment start record reaches the match unit before the segment's threads exist and resets the flow's positions, and records carry the segment sequence.
     - ``top_dr4``, ``match_directed``
   * - DR-5
     - Group 0's head at offset 10 is still reading its rule IDs while group 0 has stepped to 40, and group 1's event at 20 leaves first. Ties and the wrapping flow offset are also open.
     - high
     - A true merge on list heads with key (segment, offset), an unresolved head blocks its flow, ties go to the lower group index, and the flow offset is only reported. The byte-limit count saturates.
     - ``top_dr5``, ``match_directed``, ``match_ties``; the wrap of the 32-bit flow offset is not yet tested
   * - DR-6
     - A flow end frees a context that holds the next connection's pending segment, or a flow start at arrival overwrites a scanning context.
     - high
     - Pending lists live in the ingress, flow_start applies at its segment's start and flow_end at its segment's finish.
     - ``top_dr6``
   * - DR-7
     - A context read error loses the pending list and leaks the slot's flow count, so that slot never retires.
     - high
     - Pending lists live in the ingress. A read error restarts the flow on the active slot, latches the flow ID and offers a count-correction register. A write error keeps the context resident and pinned until the flow ends.
     - ``top_ctx_err``, ``top_dr7_wb_err``, ``fcm_ctx_read_err``, ``fcm_ctx_write_err``
   * - DR-8
     - No slot is active between reset and the first COMMIT, so an early packet binds to an unloaded slot 0.
     - medium
     - The packet input stays closed until the first COMMIT, and AXI4-Lite opens when the block is ready.
     - ``top_dr8``, ``top_reset``
   * - DR-9
     - Little's law over 2,048 pages gives at most 14.9 cycles per byte for the slower group, not 16.
     - medium
     - The budget was corrected, and the step loop's share is kept near 10 cycles per byte.
     - not yet covered: the throughput test that reports buffer occupancy is not written
   * - DR-10
     - The bank arbitration stage would hold the hash, decode, 32-input arbiter, winner select and fan-out, 2.2 to 2.5 ns of a 2.5 ns cycle.
     - medium
     - The bank hash is computed in the address stage from per-field hashes, with the hash of the table base computed when the descriptor is written.
     - not yet covered: no synthesis run of the full block is in the repository

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-11
     - A reset does not clear the DRAM context array. A flow written back valid before the reset is resumed afterwards at its old state under a newly committed rule set, and its end decrements a slot count it never incremented.
     - high
     - The first COMMIT after reset writes the whole context array invalid before the input opens. CTX_FLOWS sizes the array.
     - ``top_stale_ctx``, ``top_stale_ctx_reset``
   * - DR-12
     - A flow that closes without payload cannot carry flow_end, so its slot's flow count never reaches zero and the next COMMIT is refused for good.
     - high
     - A zero-length packet is a legal segment that takes its place in the flow's order, applies its flow flags and is released as one empty beat.
     - ``top_zero_len``
   * - DR-13
     - With L1-resident tables and mostly non-matching traffic, half of all steps read the start state's row, which is one line in one bank, so lane utilization falls far below 70%.
     - high
     - A hot-row table per cluster serves the steps of each group's start state and of one named state, in 64 banks with same-word broadcast and no misses. It replaced the proposed per-lane copy of the start rows, as reviewed below.
     - ``cluster_hot_util`` on tables built from regexes, start-state dominated, at least 70% useful issue slots; ``cluster_hot_line`` serves 32 lanes on one word in one cycle; ``cluster_hot_mixed``
   * - DR-14
     - A read error while COMMIT loads the class maps leaves wrong classes in the lanes, and the slot is activated anyway.
     - high
     - A read error fails the COMMIT: the slot returns to FREE, the old slot stays active and the epoch is unchanged.
     - ``top_commit_err``
   * - DR-15
     - AXI reads outstanding at a reset of the block alone return later and are taken as data for new reads with the same ID.
     - high
     - The DRAM port must be reset with the block, as the interface document states.
     - not testable in simulation beyond the rule itself, because the testbench resets its DRAM model with the block
   * - DR-16
     - Contexts held by write errors fill every way of a set, the flows that map to it wait, their segments fill the payload buffer and all traffic stops.
     - high
     - A segment whose context set is held entirely by write errors is released unscanned, in order, with err.
     - ``fcm_ctx_write_err_set``, ``top_pinned_set``

Review of the hot-row amendment
-------------------------------

The start-row table was reviewed again against a mostly non-matching workload before it was built. Its first finding is DR-13 above. The others changed it into the hot-row table that the specification describes.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-17
     - The start-row bank used only the class and group[1:0]. Groups 0 and 4, or both slots of one group after a COMMIT, put their dominant class (about 80% of bytes) into one bank as two different words, and about 64% of lanes are served (47% with 16 groups mixed).
     - high
     - The bank is ``class ^ key`` with one 6-bit key per (slot, group, row) in HOT_KEY. The reset keys differ for every row of a slot and keep classes 0 and 1 of all rows of a slot apart.
     - ``cluster_hot_groups8`` with 8 groups mixed in one cluster; ``cluster_hot_two_slots`` with the same tables in both slots and threads of both slots mixed; ``cluster_hot_same_keys`` and ``cluster_hot_random_keys`` for correctness with colliding and random keys. A run in which a COMMIT lands while flows of the old slot still scan is not written
   * - DR-18
     - The busiest row is often not the start state. With ``GET.*cmd\.exe``, every HTTP flow rests in the state after ``GET`` for the rest of the flow, all its lanes read one L1 line, and 40 to 64% of lanes are served.
     - high
     - Two hot rows per group and slot, the start state and the state in HOT_STATE. The count is the package parameter ``HOT_ROWS``.
     - ``cluster_hot_util`` with dot-star rules whose ``GET`` prefix opens most flows
   * - DR-19
     - A class at or above the row size reads an undefined hot-row entry (left from the previous rule set, or X after reset), while the L1 path reads a neighbouring state's entry.
     - medium
     - A class at or above 2^row_shift is a table error on both paths, and the step reads neither.
     - ``cluster_class_err``, with classes beyond the row on hot and on cold states, against the testbench's table model

Review of the packing and early-free amendments
-----------------------------------------------

Warp packing in the scheduler and early page freeing in the lookaside variant were reviewed before they were built. The review numbered its findings DR-17 to DR-19, which this document already uses for the hot-row review, so they are listed here as DR-20 to DR-22.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-20
     - Lookaside pages that no thread walks are never freed. A segment whose profile has no groups, or whose payload read fails after its pages were taken, finishes without a thread, so nothing moves past its pages. A few hundred such segments hold all 2,048 pages and the lookaside path hangs.
     - high
     - Each segment keeps a free cursor, and a segment that finishes without threads frees its pages to its tail.
     - ``la_pages_unscanned``: segments with no groups, payload read errors and zero length among normal ones, traffic checked to keep flowing, and every page free after a batch has scanned while the completion ring holds its records, and again at the end
   * - DR-21
     - Threads that end early strand pages. Group 1 ends at offset 100 on a table read error while group 0 is at 600, so pages 0 to 3 are never freed. Freeing the chain again from the descriptor at the record would free pages twice.
     - high
     - A thread that ends for any reason moves its group's position to the segment end, and the chain is never walked twice.
     - ``la_pages_thread_err``: two-group segments whose second group ends on table read errors and table errors, with the page count checked as in ``la_pages_unscanned`` and the scoreboard and counters against the reference model. Its free-list monitors also fail a page returned while free or taken while in use
   * - DR-22
     - Folding breaks the progress argument. Threads folded into a slot that has issued 10 times keep it above the threshold for 16 more issues, and preferring the fullest slot can make a thin ready slot lose to fuller ones on every cycle until the bound expires, after each of its issues.
     - high
     - A slot switches out at most 16 issues after it was formed, folds included. Preferring fuller slots never delays a slot past the oldest-first bound, and the fallback takes the slot of the longest-waiting thread. The scheduler proof is run again.
     - ``top_progress_full`` and ``la_progress_full`` at full load on both tops, with ``top_progress`` and ``la_progress`` as their CI forms; ``top_starve`` (a starved thread is flagged with the bound at 65,535) and ``top_starve_reset`` (no wait over 4,096 cycles at the reset bound); the scheduler proof ``formal/txd_warp_sched.sby``

Review of the L2 request path and steering amendments
-----------------------------------------------------

Per-bank credits on the L2 request ports, the L2 replay queue, thread steering and the hold of MSHR-full losers were reviewed before they were built. The review numbered its findings DR-20 to DR-24, which this document already uses, so they are listed here as DR-23 to DR-27.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-23
     - A steered thread sits in two places. Thread T loses its bank, becomes its lane's FIFO head and is steered to slot B. Before B writes back, slot C is formed and pops T, and B's refill then takes T too, so one byte is stepped twice.
     - high
     - A ready thread always enters the FIFO tail. Each lane steers only its FIFO head, moving it into one slot's join entry, so a thread is in the FIFO, a join entry or a slot, never two.
     - The scheduler proof ``formal/txd_warp_sched.sby`` (a thread is in its FIFO, one join entry or one slot, never two); ``cluster_steer``, whose slot model predicts every steer; the top-level random and progress tests with the scoreboard
   * - DR-24
     - Replay entries are stranded. Bank 3's 16 MSHRs are busy when four clusters miss the same six lines. 24 entries wait, entries that merge or hit on replay use up MSHR frees, and two entries are left while every MSHR is idle, so their threads never wake once traffic stops.
     - high
     - The replay head replays whenever the queue is not empty and an MSHR is free, one a cycle, ahead of new requests. A head that finds no MSHR keeps its place.
     - ``l2_replay_drain``: four requesters miss the same six lines behind a bank whose MSHRs are all busy, then no traffic, with every request answered once and the bank idle; the L2 bank proof ``formal/txd_l2_bank.sby`` at two MSHRs, three requesters and two lines
   * - DR-25
     - A full replay queue blocks hits again. A hot bank taking 0.1 misses a cycle against 0.07 MSHR frees fills an 8-entry queue in about 300 cycles, and then its hits wait behind misses as before.
     - medium
     - The replay queue holds every request that can be outstanding at the bank, in RAM, so only a full response queue stops the bank.
     - ``l2_busy_hits``: a bank's 16 MSHRs held by 2,000-cycle reads while its hits are answered within 15 cycles (bound 100) and other banks within 96 (bound 300); the L2 hit latency printed by the throughput tests
   * - DR-26
     - Two match-unit reads of one line. If a merge kept one waiter per requester, the second read would be lost and its flow would block. The RTL was checked: each L2 waiter keeps its requester and tag, so both are answered.
     - checked
     - The specification states that each waiter keeps its requester and tag.
     - ``l2_replay_merge``: two reads of one line from one requester, one merged at replay and one merged directly, both answered
   * - DR-27
     - A merge after a read error. Line X returns an error, and its MSHR reads its waiter list and frees a cycle later. A lookup for X in between merges after the list was read and is never answered. The same window exists for a lookup in flight while a fill's tag is written.
     - high
     - An MSHR stops matching in the cycle its line or error arrives, before its waiter list is read. The L2 bank with its replay queue is proved at a small size to lose and duplicate no request.
     - The L2 bank proof in ``make formal-ci``; ``l2_replay_error`` (an error on a line with replayed and merged waiters, every waiter gets the error and the line is read again) and ``l2_fill_race``

Review of the table memory parity amendment
-------------------------------------------

Parity on the table memories was reviewed before it was built, against the step loop, the MSHRs, the L2 bank, COMMIT and retirement. The review numbered its findings DR-25 to DR-29, which this document already uses, so they are listed here as DR-28 to DR-32.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-28
     - An L2 data error leaves the bad way valid. Line X hits way 2 with a bad bit, the hit becomes a miss and the install picks way 1, so X is valid in two ways. A one-hot way encoder then reads way 3 and returns another line's entries with no error, or way 2 keeps being hit and the soft error becomes permanent. A replayed head can also lose its free MSHR to a new miss while it is converted.
     - high
     - On an L2 data error the way's valid bit is cleared at once and the request re-enters the lookup as a replay entry, so it misses, merges, allocates or waits at the usual stage. The tag parity check finishes beside the tag compare.
     - ``l2_par_data_merge`` and ``l2_par_data_full`` (a data error on a line with merged waiters and with every MSHR busy, one valid way per line afterwards), ``l2_par_tag``, ``l2_par_stuck``, ``l2_par_fill_race``; the L2 bank proof ``formal/txd_l2_bank.sby`` with conversions, to depth 24 in ``make formal-ci``; ``top_par_l2_tag`` and ``top_par_l2_data``
   * - DR-29
     - An L1 conversion meets a tag miss in one lane. W1 reads a bad word of X at cycle t, W2 reads it again at t+1 while X is still valid, and at t+3 W2's conversion and W3's tag miss of X on the same lane reach the MSHRs together, so one waiter is dropped and its segment never finishes.
     - high
     - Every L1 miss, tag miss or conversion, enters the MSHRs at one stage, the first at which the parity result is known, so a lane presents at most one miss a cycle.
     - The MSHR proof ``formal/txd_mshr.sby`` with conversions (one word failing for two lanes, a conversion followed by a join and by a second conversion); ``cluster_l1_parity`` and ``cluster_l1_parity_bcast`` (an injected word that batches of warps read back to back); ``top_par_l1``
   * - DR-30
     - Class RAM and hot-row errors last for the life of the slot. A flipped class of byte 0x20 in one lane sends most HTTP segments on that lane to the table-error path, and the next COMMIT does not help, because it loads the free slot, not the one in use. A bad start-state row falls back to the L1 and throughput drops.
     - high
     - The commit sequencer reloads the failing class entry or hot row from the slot's tables after any COMMIT in progress. Until then a class error holds the thread out of the ready FIFO and a hot row stays invalid. Only an entry that fails again after its reload takes the table-error path. A slot does not read as FREE while a reload for it is pending.
     - ``top_par_class``, ``top_par_hot`` (an error under traffic, results against the reference model, no further error after the reload), ``top_par_class_again`` (the reload's write takes a second injection, and the step takes the table-error path), ``top_par_flight``, ``top_par_retire``; ``cluster_table_parity``; ``ctrl_par_reload`` (reload writes against the memory image, their order against a COMMIT and a retirement, and the drops)
   * - DR-31
     - Parity recomputed over read-back data hides an error. A class RAM row holds both slots' fields, and a COMMIT of slot B writes A's half back as read with fresh parity, so an A field that had flipped now passes its check and steps go wrong silently.
     - high
     - One parity bit per 6-bit class field and per way's tag entry, generated from that field's write data and written only under its write enable. No write to a covered RAM recomputes parity over data that it read back.
     - ``top_par_class_commit``: an error in a slot 0 class field, then a COMMIT of slot 1, after which the error is still found
   * - DR-32
     - Injection, capture and counting cannot be predicted. "The next word written to a kind" names no single word when two clusters fill in one cycle or a COMMIT writes every class RAM, two clusters' errors in one cycle have no order, and a bad word broadcast to 20 lanes counts as 1 or 20.
     - medium
     - PAR_INJECT names kind, unit, lane and index, armed from the cycle after the register write. Errors of one cycle are captured in the order kind, unit, lane and index, and a counter counts one per failing RAM read.
     - ``ctrl_par_inject`` and ``ctrl_par_log`` (capture order over random reports of all units in one cycle, counters, write-one-to-clear, the masked interrupt), ``top_par_regs``, ``top_regs_access``

Defects found at the ports of release 1.1
-----------------------------------------

Tests written from the interface document and run at the ports of both tops found one fault in the architecture itself, a deadlock of the record credits that the first round did not cover. The other defects of that run were faults of single units, and their tests are listed in the test plan.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-33
     - A wake whose step accepts finds the thread's reserved pool entry in use and the shared credits below their reserve. The write-back holds the wake, so the MSHR's wake engine waits for that lane, no further fill is written, and every parked thread of the cluster stays parked. The slowest groups of the flows whose records hold the shared credits are among them, so no record leaves and the block stops (four groups a flow over tables larger than the L1, one cluster of 8 lanes, after about 11,000 cycles).
     - high
     - The write-back takes every wake. A wake that finds no room for its record is taken as a loser, as an S5 step is, and its thread enters the ready FIFO with the step not taken and issues it again. No step that needs a record holds a wake register, an MSHR or a fill.
     - ``top_wake_credit``, ``top_wake_credit_err`` (table line read errors) and ``top_wake_credit_lists`` (lists of up to 255 rules), and their ``la_`` forms, on one cluster of 8 lanes; ``cluster_wake_credit`` and ``cluster_wake_credit_err``
