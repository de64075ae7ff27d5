Texoma-DFA specification
========================

Texoma-DFA scans reassembled TCP segments against DFA rule groups whose transition tables live in DRAM. Lanes of SIMT clusters walk the tables one byte per step, a cache hierarchy keeps the hot rows on chip, and a match unit turns accepting states into ordered match events. The block sits between TCP reassembly and the verdict logic of a security appliance and scans 100 Gb/s of payload at 400 MHz. What you see at its ports is given in the Texoma-DFA interface document.

Sizes
-----

Every size is a parameter of the package ``txd_pkg``. The build macros in ``txd_config.svh`` change the ones that differ between builds.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Full size
     - Layout build
   * - Clusters x lanes
     - 4 x 32
     - 1 x 8
   * - Warp slots per cluster
     - 8
     - 8
   * - Threads per lane
     - 32
     - 32
   * - L1 per cluster
     - 64 KiB, 64 banks of 1 KiB, 2-way, 64-byte lines
     - same
   * - L1 MSHRs per cluster
     - 32
     - 32
   * - Hot-row table per cluster
     - 16 KiB, 64 banks, 2 rows per group and slot
     - same
   * - L2
     - 1 MiB, 8 banks, 16 MSHRs per bank
     - 128 KiB
   * - Payload buffer
     - 512 KiB, 2,048 pages of 256 bytes, 16 banks
     - 64 KiB, 256 pages
   * - Pending-flow table
     - 4,096 entries, 4-way
     - 512 entries
   * - Flow context cache
     - 8,192 contexts of 32 bytes, 4-way
     - 256 contexts
   * - Flows, groups per slot, profiles
     - 2^20, 16, 64
     - same
   * - DRAM master
     - AXI4, 512-bit data, 40-bit address, 128 reads outstanding
     - same

Block diagram
-------------

::

     AXI4-Stream in                                        AXI4-Stream out, events
          |                                                        ^
          v                                                        |
     +----------+  rows   +-------------+  rows   +-----------------+---+
     | ingress  |-------->| payload buf |-------->| egress (inline)     |
     | pending  |         +-------------+         +---------------------+
     | flows    |               | windows                  ^ events, done tokens
     +----------+               v                          |
        | start  ^ finish  +-----------------------+   +---------+
        v        |         | cluster x4            |-->| match   |
     +----------------+    |  lane queues, warp    |   | unit    |
     | flow context   |--->|  scheduler, operand   |   +---------+
     | manager        |    |  collector, transition|        |
     +----------------+    |  pipeline, L1, MSHRs  |        |
        | contexts         +-----------------------+        |
        |                              | lines              | match records
        |                              v                    v
        |                  +------------------------------------+
        |                  | L2, 8 banks                        |
        |                  +------------------------------------+
        v                              |
     +---------------------------------------+     +------------------+
     | AXI4 DRAM master, 128 read tags       |     | control, AXI4-Lite|
     +---------------------------------------+     +------------------+

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Unit
     - Instances
     - Job
   * - Ingress (``txd_ingress``, ``txd_payload_buf``)
     - 1
     - Segments, page allocation, payload banks and their arbitration, segment descriptors, pending-flow table with the segment lock, start queue, backpressure
   * - Flow context manager (``txd_fcm``)
     - 1
     - Context cache with DRAM write-back, segment start and finish, version binding, thread allocation
   * - Warp scheduler and lane queues (``txd_warp_sched``, ``txd_lane_queue``)
     - per cluster
     - Thread entries, ready queues, warp slots, threshold switching, oldest-first fallback
   * - Operand collector (``txd_opcoll``)
     - per cluster
     - State register files, windows and window fetch, class lookup, write-back
   * - Transition pipeline (``txd_xpipe``, ``txd_l1``, ``txd_hot_table``)
     - per cluster
     - Address generation, hot-state compare, bank arbitration with same-word broadcast, L1 banks, hot-row banks
   * - Miss handling (``txd_mshr``)
     - per cluster
     - 32 MSHRs with lane-waiter merging, L2 requests, fills and wake-up
   * - L2 and DRAM master (``txd_l2``, ``txd_axi_master``)
     - 1
     - Eight banks with MSHRs, request and response crossbars, AXI4 master with a shared read-tag pool
   * - Match unit (``txd_match``)
     - 1
     - Accept records, match-list walk, per-flow merge across groups, done tokens
   * - Egress (``txd_egress_inline``)
     - 1
     - Packet release with verdict, match event stream
   * - Control (``txd_ctrl``)
     - 1
     - AXI4-Lite registers, commit sequencer, version manager, interrupts, counters

``txd_core`` holds every unit that the two variants share. ``txd_inline_top`` adds the stream ports around it.

Threads
-------

A thread is one (flow, group) pair scanning one segment. Its 64-bit state vector holds the 24-bit DFA state, the 16-bit segment offset, the 4-bit group ID, the 2-bit group index within the flow, the version slot and the rescan and error flags. The rest of what a thread needs (context slot, segment descriptor, length, pages, table base) is written into a per-lane thread table when the thread is created.

Threads are bound to a lane for life. Each lane owns 32 thread entries, and each entry is free, ready, active, parked, refilling or ending. A ready entry sits in the lane's ready FIFO. An active entry belongs to a warp slot. A parked entry waits on an MSHR. A refilling entry has stepped to the end of its window and waits for the next one. An ending entry has finished and waits until the match unit has released its reserved pool entry, after which the entry is free and its credit returns to the flow context manager.

Every thread entry keeps two 16-byte windows of its segment, the one it steps in and the next one, with the offset and the numbers of the current and next payload pages of its next fetch. Window *k* of a thread lands in bank *k* mod 2, so the bank a step reads is the bit above the window position in the thread's step count, and no per-entry bank pointer is needed. A window fetch returns the link of the next page as well, so the page after next is known one stage ahead of the fetch that enters it.

The next window is prefetched. The first step that a thread issues in a window asks for the next one when the segment has bytes past the current window, and the lane queue keeps for each entry whether its next window is not asked for, wanted, in flight or landed. A step at the last byte of a window that finds the next window landed at its issue is not flagged as a window end, so the thread stays in its slot and steps into the other bank. The lane queue notes the crossing at that issue and completes it at the write-back that takes the step, which frees the entry to ask for the window after. A thread whose next window is not in at the issue leaves its slot at the write-back as before. If the window has landed by then, the thread goes straight back to the ready FIFO, and otherwise it waits as a refilling entry and enters the FIFO when its window lands.

Each lane holds one fetch candidate in a register, picked in rotation among the entries that want a window, waiting or not. Waiting threads are not put first: with the window ports near their limit that starves the prefetches, and most threads then wait at the end of every window. A thread that ends on an error may leave one prefetched window unused, and its entry is not freed while that window is on its way or held as the lane's candidate. On the lookaside top a window that finishes a page is fetched only when its thread waits for it, because the page report of a prefetch could otherwise reach the free unit after the end report of a thread that stopped early.

Warp slots
----------

A warp slot holds at most one thread per lane. It is formed by popping the head of every lane's ready FIFO, which moves no data because the state vector and window stay in the lane. The slot then issues until it is switched out. A lane leaves the warp when its thread loses a bank conflict, misses, finishes or uses up its window before the next one has landed. A slot is switched out at the write-back of a step when no lane stays, when that step was its 16th issue since it was formed, or when fewer lanes stay than the threshold in WARP_CTRL while another slot waits to issue. A thin slot with no other slot waiting issues again instead, because switching it out would leave the issue cycle empty. Losers leave on most issues, so the default threshold is high and slots re-form often, which keeps warps close to 32 lanes.

A thread that becomes ready (new, woken by a fill, with its window arrived, at a window end that found the next window landed, or after losing a bank) always enters the tail of its lane's ready FIFO. A thread is therefore in exactly one place: its ready FIFO, a slot's join entry, or a slot. Formation and steering both take FIFO heads, so both serve a lane's ready threads in order.

Each lane's ready FIFO holds entry numbers and has 32 slots, one per thread entry, so it never overflows. Up to five threads of a lane can become ready in one cycle, and all of them enter the tail in that cycle in this order: a loser or another write-back to ready, a thread of a switched-out slot that was not folded, a thread woken by a fill, a thread whose window arrived, and a held thread that the lane releases. The head entry, its valid flag and a flag telling whether another thread waits behind it are registered. A thread that enters an empty FIFO is therefore at the head in the next cycle whatever its source, and a pop only selects between two prepared next heads.

A thread steps once per rotation of the slots, so its pace is set by the number of slots in rotation once that number is above the six stages of the loop. The scheduler therefore packs the ready threads into as few slots as they fill:

* A warp of at least the threshold may be formed in any empty slot. A thinner warp is formed only while fewer than six slots are in use, not counting a slot whose 16th issue is in flight, or once a lane has had a ready thread for longer than the oldest-first bound without a formation. A warp is therefore ready when the capped slot switches out.
* In every cycle without a formation, each lane steers the head of its ready FIFO into the join entry of the best open slot that has the lane free, and pops it. A slot is open while it is in use, has at least two issues left, is not in its write-back, and is not the target of a fold in that cycle. The lane is free when the slot holds no thread of that lane and its join entry for the lane is empty. The best slot is the one with the most threads (join entries included), then the one with fewer issues made, then the lower slot number. The slots are ranked once a cycle from their registered counts, and each lane takes the first ranked slot in which it is free.
* A slot's join entries are issued with the slot's next pick. For a slot in flight, that is the pick in its write-back cycle or a later one, so a thin slot empties and leaves the rotation while its lanes' ready threads go to fuller slots. A slot with join entries is not switched out for its lane count, and it always has an issue left for them.
* When a slot switches out, each of its remaining threads whose lane is free in the fullest other slot moves into that slot (a fold). The target must hold at least as many threads as the switched slot kept, must not be in write-back, and must have at least two issues left. The other threads go to the tail of their ready FIFOs at their current offsets.
* A folded or joined thread is issued with the slot's next step, after the slot's step in flight has been written back. Until then the slot is not switched out for its lane count. Folded and joined threads do not restart the slot's count of 16 issues.
* The scheduler issues one slot a cycle, the ready slot with the most threads, lower slot number first on a tie. A slot cannot issue again until its previous step has been written back, and the slot in write-back issues again in that same cycle when no other slot waits.

Once any ready slot has waited longer than the oldest-first bound in WARP_CTRL, the scheduler takes the slot holding the thread that has waited longest instead. A slot's wait counts the cycles it is ready without issuing, and the cycles its folded and joined threads wait for it to issue. A ready slot therefore issues within the bound plus 24 cycles (three for each slot), a joined thread within the bound plus 30 cycles, and no ready thread waits more than 4,096 cycles for issue at the reset bound.

The step loop
-------------

The loop from reading a thread's state to writing its next state back takes exactly six cycles, so a cluster interleaves at least six warp slots to issue every cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0
     - State register read with bypass, and class lookup of the byte in the lane's class RAM
   * - S1
     - Entry address and L1 bank hash, hot-state compare and hot-row bank, class range check
   * - S2
     - Bank arbitration with same-word broadcast, in the L1 and in the hot-row table
   * - S3
     - Tag compare and data RAM read, hot-row bank read
   * - S4
     - Response crossbar to the lanes
   * - S5
     - Write-back of the next state, offset and flags, accept records and completion

The S4 result leaves the transition pipeline without a register, and each lane's write-back registers it at the start of S5. The flop that feeds the wide decode of the write-back is then placed beside it, not across the pipeline's border.

A wake crosses the border in the same way. In the cycle a waiter leaves its MSHR list, the MSHR block sends the waiter's entry, its word of the fill line and the error flag unregistered, and the lane's wake register, which sits in its write-back, takes them at the end of that cycle. The wake is decoded and written back from that register in the next cycle, so a waiter completes its step as before, one cycle after it leaves its list at the earliest. The MSHR block keeps one flag per lane that follows the valid of that wake register. A waiter leaves its list only while the flag is clear or the write-back takes the wake held, so that the write-back's ready is the only signal of that choice which crosses the border. The write-back takes every wake in the cycle after it is loaded, so the ready carries no decode of the wake. A wake whose step needs a record and finds no room for it is taken as a loser (see Match unit). The error flag of the fill being woken is held once per lane, and each copy drives only its own lane's wake, so that no single flop reaches all lanes across the border.

The same holds at the pipeline's input. Each lane's operand collector sends the entry, state, slot, group and table fields of its step from S0, and the transition pipeline registers them for S1 on its own side of the cluster. The long wire from a lane then runs from the macro outputs to a flop and has the whole cycle. Only the class, which the lane selects from its class RAM row in S1, crosses the border within the address stage.

Synthesis builds the transition pipeline once for its four places and splits the period at each bit of its border, giving the side outside the pipeline about what it was first estimated to need. A flop outside that drives a pipeline input straight has no logic to speed up when the final estimate finds it later. The registers at the border therefore sit on the side of their loads where the stage allows it, so that the border is crossed before them:

.. list-table::
   :header-rows: 1

   * - Register
     - Sits in
     - Why
   * - Hot states and keys of every group (``hot_desc_r``)
     - Transition pipeline, S1
     - Loaded from the group descriptors one cycle behind them. Only the descriptor wires cross the border, and the register feeds the hot compare of every lane inside the pipeline.
   * - Hot-row served flags (``s3_hot_served_r``)
     - Transition pipeline, S3
     - Loaded from the arbiter's unregistered flags, without a reset gate, because the S2 arbiter ends close to the border. The arbiter's own copy (``lane_served_r``) stays in the table for the hit count.
   * - Wake register (``wake_r``)
     - Each lane's write-back
     - Loaded from the waiter that leaves its MSHR list, so the wake decode starts from a flop beside it.
   * - Fill error flag (``wake_err_r``)
     - Each lane's MSHR waiter list
     - One copy per lane, held apart by a keep attribute, so that no flop drives the wakes of all lanes.
   * - Class select (``issue_cls_pick_r``)
     - Each operand collector, S1
     - One flag per slot and group, loaded with the S1 issue registers, so the late class RAM output passes an AND-OR to the pipeline.

Class lookup does not depend on the state, so each lane chooses the byte from its window and reads the class RAM row of that byte in S0, and the group's six bits are selected from the row in S1. Each lane's class RAM holds the 256-entry maps of all 16 groups of both version slots, one row of 96 class bits and 16 parity bits per byte value and slot, loaded by the commit sequencer. The copies are deliberate, because 128 lookups a cycle cannot share fewer RAMs.

Each lane keeps its 32 thread entries in register-file macros with one read and one write port. The two window banks, the fields written at creation, the table fields and two banks of step fields are all read at the pick, by one address, and each has a single writer. A window may land while its thread is picked, because it lands in the bank that the thread does not read. A hit and a wake can write two different entries of one lane in the same cycle, so the step fields have a bank for each, and two bits per entry name the bank that holds the newer word. A lane picked again in its own write-back cycle reads its entry before that write lands, so S0 takes the write-back word from a register instead. Two arrays stay in flops. The page numbers, fetch offset and landing bank of each entry are read for the fetch candidate and rewritten when a window lands, in one cycle. The operands kept for a parked step's wake are read as its waiter enters the wake register and used in the next cycle, where a macro's clock-to-output time would leave too little of that cycle.

The host aligns every transition table to its padded size, so the entry address is ``base | state << (row_shift + 2) | class << 2`` and needs no adder. The L1 bank is a six-bit XOR fold of the line address. The fold is linear and the three fields occupy disjoint bits, so the hash of the base is computed once when the group descriptor is written and the address stage only folds the state and class parts. This leaves the arbitration stage with the 32-input arbiter and the winner select.

Each lane presents one 32-bit word request to the L1. Per bank, one winner is chosen by rotating priority, and every lane whose word address equals the winner's receives the same word. Other lanes on that bank lose: their thread returns to the tail of its ready FIFO with its step not taken, and the lane leaves the warp. A hit writes the next state, the offset plus one and the flags back. A next state with bits at or above the group's state width is a table error, which ends the thread. So is a class at or above the group's row size (2^row_shift entries), on the L1 path and on the hot-row path alike. Such a step reads neither the L1 nor the hot-row table and completes in S4 with the error, because its entry would belong to another state's row or to no row at all. An accept produces an accept record for the match unit. An offset equal to the segment length ends the thread, and its completion marker follows its accept records to the match unit.

Hot rows
--------

Most bytes of mostly non-matching traffic step from a few states: a group's start state, and the resting state that a dot-star rule reaches after its prefix (for example the state after ``GET`` and a space in every HTTP flow). Each of these rows is one L1 line in one bank, so the L1 alone would serve such steps a few lanes a cycle. Each cluster therefore keeps a hot-row table beside the L1. It holds ``HOT_ROWS`` rows (2 by default) for each of the 16 groups of both version slots. Row 0 is the start state's row. Row 1 is the row of the state named in the group's HOT_STATE register, used only while its valid bit is set. A row has 64 entries of 32 bits, so the table holds 16 KiB per cluster.

The table is split into 64 banks of 64 words, each a 1R1W RAM built from two register-file macros. The word of (slot, group, row, class) is in bank ``class ^ key`` at address ``{slot, group, row}``, where the 6-bit key of each row comes from the group's HOT_KEY register. A row therefore puts every class in a different bank, and two rows put their dominant class into one bank only when the host gives them keys that do so. The reset keys (see the interface document) differ for every row of one slot.

In S1 each lane looks up the hot states and keys of its step's (slot, group) in a copy of the group descriptors, registered one cycle behind them inside the transition pipeline, and compares its state with them. A step whose state equals a hot state of its group, and whose class is within the row, asks the hot-row table instead of the L1. In S2 each hot-row bank picks one winner by rotating priority, every lane that asks for the winner's word is served with it, and the other lanes on that bank lose and requeue exactly as L1 losers do. The winner's bank is read in S3 and the word reaches the lane in S4 through the response crossbar. Each lane's hot address drives the same-word compare of every lane, so the arbiter registers the winning lane's index and a copy of the lane addresses, and selects each bank's read address from them in S3. The arbiter sends the served flags to the transition pipeline unregistered at the end of S2, and the pipeline registers them for S3 and S4 on its own side. The table keeps its own registered flags for the hit count. A hot-row step never misses and never takes an MSHR, so the loop stays six cycles. The hot compare and the key select sit in S1 next to the L1 bank hash, and S2 has only the arbiter and the same-word compare, as on the L1 path.

The commit sequencer loads the rows of the slot being committed after its class maps. It reads the lines of each used row through the L2 (one line for a row of up to 16 entries, two or four for longer rows) and broadcasts each line to every cluster with its slot, group, row, part, key and word offset. Each bank takes at most one word of a line. A read error on one of these lines fails the COMMIT just as a class-map read error does. The rows of a retired slot stay in the table until the next COMMIT of that slot overwrites them. Steps of the other slot never read them, and no step of a slot runs while it is loaded. A reload after a parity error writes a row that is marked invalid, so no step reads it either.

Miss handling
-------------

A miss parks the thread on an MSHR keyed by line address and version slot and takes the lane out of the warp. A second miss to a pending line joins that MSHR. Each MSHR keeps its waiters per lane, so a fill wakes one waiter in every lane each cycle. The fill completes the parked step: the waiter's word is taken from the fill line, the next state is written back through the same path as a hit, and the thread enters its ready FIFO with the step done. A wake that needs a record and finds no reserved pool entry, no shared credit or no place in the lane's record queue is taken as a loser instead. Its thread enters the ready FIFO with the step not taken and issues the step again, which normally hits the line just filled. It can miss again if the line has been evicted or was not cached, and then reads the line again. Because a wake that finds room always completes its step, eviction cannot livelock a thread, and a wake never waits, so one lane short of room does not stop the fills of the cluster. A miss that finds all 32 MSHRs busy is held instead. Its step is not taken, as for a loser, but the thread stays out of the ready FIFO, so that it does not take a bank from lanes that would hit. While any MSHR is free, each lane releases one held thread a cycle, in rotation, into the tail of its ready FIFO. A busy MSHR always frees once its fill has woken its waiters, and with none busy the hold ends in the next cycle, so a held thread is never stranded.

The MSHR lookup is the L1 tag compare itself. A miss that allocates an MSHR reserves a way of its set as pending, and a later miss to that line matches the pending way and joins. One MSHR is allocated per cycle. A miss also loses when both ways of its set are pending. A fill is written into its bank in one cycle in which that bank is closed to reads, the way becomes valid at the end of that cycle, and the waiters wake from the next cycle on. A cluster writes at most one fill at a time, so the next L2 response waits until the previous fill's waiters have all moved to their wake registers. An MSHR frees in the cycle its last waiter moves into a wake register.

An AXI read error poisons the request. The line is not cached, every waiter completes its step with the error flag, and its thread ends. A waiter whose wake is taken as a loser misses on its next issue of the step and reads the line again, so it ends with the error when that read fails too. Because the way goes back to invalid, a miss that arrives while the failed MSHR is still waking its waiters allocates a new MSHR and reads the line again, so for a few cycles two MSHRs can hold one line, of which only one waits for a fill. The group's saved state becomes its start state and the segment's verdict carries the error.

Parity in the cluster
---------------------

The L1 data RAMs, the hot-row banks and the class RAMs of a cluster carry even parity. An L1 line has one parity bit per 32-bit entry (16 per line), a hot-row word has one bit, and a class RAM row has one bit per group's 6-bit field (16 per row and slot). Each bit is generated from its own entry's write data and written with it. No write computes parity over data read back from the RAM, so a fill or a COMMIT never hides an error in an entry that it does not write. The L1 tags, the group descriptor copies and the thread arrays are flops or flow state and are not covered.

The checks sit where the word is already read, so the loop stays six cycles (``cluster_same_line`` measures it):

.. list-table::
   :header-rows: 1

   * - Memory
     - Checked in
     - Action on an error
   * - L1 data
     - S4, on the word the bank read
     - The step is not committed. The bank converts the read into a miss in S4. A way that is still valid takes a new MSHR and is refetched in place, a way that an earlier conversion made pending is joined, and a conversion that gets no MSHR invalidates the way and loses, held as a miss that finds all MSHRs busy when none is free. The waiters wake with their word of the fill.
   * - Hot-row bank
     - S4, on the word the bank read
     - The step loses as a bank loser does. The row is marked invalid in this cluster, and its steps use the L1 until the part of the row that holds the failed word has been written again.
   * - Class RAM
     - S1, on the group's field
     - The step loses and the thread is held out of the ready FIFO until the field is written again. A field that fails again after that write ends the thread as a table error.

A conversion is allocated in S4, while tag misses allocate in S3 and park in S4. Every waiter therefore enters the MSHRs in S4, a lane presents at most one waiter a cycle, and a conversion merges with a later miss to its line as any two misses do. The MSHR allocation of a cycle goes to the conversion of the lowest bank if there is one, and the tag misses of that cycle lose. A bank that converts takes no allocation for its own S3 miss in the same cycle, because that miss could choose the converted way as its victim. A word broadcast to many lanes is one read, so it converts once and all its lanes park on the same MSHR.

Each lane tracks one class field that failed, with a flag that is set when the field is written. While the flag is clear, the lane asks for the field's reload once and releases no held thread, so a thread held because all MSHRs were busy also waits in that lane until the write. A field that fails while the flag is set is the table error. A read of the field that passes clears the tracking, and a failure of another field while the flag is set moves the tracking to that field. A failure of another field while the flag is still clear holds its thread without a request, and that field is tracked when the thread fails again after the release.

A hot-row mark asks for the row's reload once. The cluster sends the requests to the commit sequencer one at a time, the hot rows first (lowest row address) and then the class fields (lowest lane). The reloads come back through the normal class-map and hot-row load paths, and only the cluster and lane that a reload names take it. The last write of a hot-row reload clears the row's mark, and so does any earlier write of the part that holds the failed word. A class reload whose line read failed writes nothing but still releases the waiting threads. Their next read of the field fails with the flag set, so they end as table errors and count as uncorrected.

An armed injection of a kind and of this cluster stores wrong parity in the next write of the named entry: a fill of the named L1 way, a hot-row line write that covers the named bank and row, or a class write of the named row in the named lane. The cluster pulses ``o_par_injected`` in the cycle of that write and injects nothing more until the armed bit has dropped.

The parity ports of ``txd_cluster`` are:

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_par_inject``
     - in
     - The control unit's injection register. Kind, unit and index must match, and for the class kind the lane too
   * - ``o_par_injected``
     - out
     - High for one cycle, in the cycle of the write that stored wrong parity
   * - ``o_par_l1_report``, ``o_par_hot_report``, ``o_par_class_report``
     - out
     - Per cycle, registered: the number of failing reads (one per bank read for the L1 and the hot-row table, one per lane for the class RAMs) and the first error by lane, then index. Class fields that fail again after their reload count as uncorrected, all others as corrected
   * - ``o_reload_valid``, ``o_reload``, ``i_reload_ready``
     - out, out, in
     - A reload request for a hot row (slot, group, row) or a class field (slot, group, lane, byte). Valid/ready, held while stalled

The index of a report or an injection is ``{L1 bank, set, way, entry}`` for L1 data, ``{hot bank, slot, group, row}`` for a hot-row word and ``{slot, group, byte}`` for a class field. The lane of an L1 or hot-row report is the lowest lane served by the failing read.

Memory hierarchy
----------------

An L1 bank is 1 KiB, two-way, with eight sets of 64-byte lines, tags in flops and data in one single-port RAM. A fill write has priority over the reads of its bank, and the reads it displaces lose. The tables are read-only to the block, so no line is ever dirty.

L1 MSHRs send line requests to the L2 bank selected by the line address, an XOR fold of the line address into three bits (``l2_bank_of`` in ``txd_pkg``). No request waits behind a request to another bank. The L2 keeps a small input queue of ``L2_IN_DEPTH`` entries (2) for each pair of requester and bank, and each requester (the MSHR file of every cluster, the match unit and the commit sequencer) holds one credit per entry. A requester sends, among its pending line requests, one whose bank has a credit, taking the banks in rotation, and spends that credit. The L2 returns the credit in the cycle the bank takes the request from the queue. Each bank takes one request a cycle from its input queues in rotating order over the requesters.

An L2 bank looks up its tags once per cycle whether or not its MSHRs are free, returns 512-bit lines to the requester and, on a miss, allocates one of its 16 MSHRs, merging requests for the same line from every cluster, the match unit and the commit sequencer. Each waiter of an MSHR keeps its requester and tag, so two requests of one requester for one line are both answered. A miss that finds no free MSHR and no pending MSHR for its line goes to the tail of the bank's replay queue and takes no MSHR yet. Whenever the replay queue is not empty and an MSHR is free, its head passes through the tag lookup again, one a cycle and ahead of new requests, so it hits if the line was installed meanwhile, merges if another request took an MSHR for it, or allocates. A head that again finds no free MSHR keeps its place. A new miss that finds a free MSHR while older entries wait in the replay queue joins the tail, so replayed requests are not overtaken. The replay queue holds ``L2_REPLAY_DEPTH`` entries (256) in RAM, more than every request that can be outstanding at a bank (32 per cluster, 32 of the match unit and one of the commit sequencer), so a bank stops taking requests only while its response queue is full, and then only requests to that bank wait. Hits and merges therefore go on while a bank waits on DRAM. An MSHR stops matching lookups in the cycle its line or error arrives, before its waiter list is read, so a later lookup hits the new tag or, after an error, misses and allocates again.

A bank puts each response into a queue of two entries for its requester, so a requester that holds its ready low stops the bank's responses to the other requesters only once two of its own wait there. The response of each requester then passes a register behind the crossbar of the eight banks, so that neither the crossbar nor the wires to the requester share a cycle with the bank. The AXI master issues single-beat 64-byte reads from a pool of 128 read tags that the L2 banks share with the flow context manager, with a few tags reserved for contexts so that neither side starves. Reads with different IDs may return in any order. Contexts bypass the L2.

The ports of ``txd_l2`` for each requester *p* are:

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_req_valid[p]``, ``i_req[p]``
     - in
     - A line request (line, version slot, tag). The requester asserts it only while ``o_req_open[p]`` is high and it holds a credit for the request's bank. There is no ready: the request enters its bank's input queue in the same cycle
   * - ``o_req_open[p]``
     - out
     - High once the L2 is ready after reset. A requester starts with ``L2_IN_DEPTH`` credits for every bank, and restores them at its own reset, which is the L2's reset
   * - ``o_req_credit[p]``
     - out
     - One bit per bank, high for one cycle when the bank takes a request of requester *p* from its queue, returning one credit
   * - ``o_resp_valid[p]``, ``i_resp_ready[p]``, ``o_resp[p]``
     - out, in, out
     - The answer (tag, error, line) of each request, exactly once, in any order across lines and banks. Valid/ready, with the response held while stalled

Every L1 and L2 tag carries the version slot of the request that filled it, and a line of one slot never hits for the other.

Every operation in an L2 bank passes four stages. Stage 0 chooses the operation and reads the tag RAMs, stage 1 compares the tags of the four ways, stage 2 reads or writes the data RAM and searches the MSHRs, and stage 3 queues the response. Each way has its own single-port tag RAM of ``L2_SETS`` words (512 at full size), and each word holds the way's valid bit, version slot and tag. Stage 0 serves, in this order, a tag write of a fill, of the sweep walk or of a way clear after a data parity error, a read of the sweep walk, a fill's read of its set, the answer to a fill's next waiter, the replay head and a new request.

The replay queue keeps its entries in a 1R1W RAM and the two oldest of them in registers. The head stays in its register while it is looked up, and it is removed only when the lookup merges or allocates in stage 2, or when its hit passes the data parity check in stage 3. A head that finds no MSHR keeps its register and is issued again later. Only one replayed lookup is in the pipeline at a time, so the head is looked up at most once every three cycles. The head is issued only while an MSHR is free and more waiter entries are free than there are lookups ahead of it in stages 1 and 2. New lookups do not allocate while the queue holds an entry, so the free MSHR is still free when the head reaches stage 2. When the head waits only for the lookups ahead of it, the bank takes no new request until they have passed, so a stream of merges cannot keep every waiter entry taken.

A fill clears its MSHR's match flag in the cycle the DRAM response is taken, so a lookup merges only if it reaches stage 2 in that cycle or earlier, and the waiter list is read in the next cycle. The fill then reads its set through stage 0 on a cycle given to fills, and stage 1 chooses the victim from the set just read: the lowest way whose tag fails its parity check, else the lowest invalid way, else the way of a rotating pointer. Two cycles after the read the fill writes the tag, and the line into the data RAM, and its MSHR is freed. No new lookup enters stage 0 in the cycle between, because a lookup that read the old tags of the victim would read the data RAM after the line was replaced. From the next cycle on the waiters are answered, one a cycle. A lookup of the fill's line that reaches stage 2 after the match flag was cleared and before the tag write read its tags too early, so it is sent to the replay queue. Looked up again it hits the new line or, after an error, allocates a new MSHR. A line that returned an error is not cached, and every waiter receives the error.

After reset a bank writes every set of its tag RAMs to invalid, one set a cycle, so it is ready at most ``L2_SETS + 1`` cycles after ``i_rst_n`` goes high (513 at full size). A sweep walks the sets on every other cycle and fills use the cycles between, so a busy bank cannot delay a retirement. The walk reads a set and, two cycles later, writes each way whose valid bit is set and whose slot is the swept one back as invalid. A bank pulses ``o_sweep_done`` at most ``4 × L2_SETS + 3`` cycles after the cycle of its sweep request (2,051 cycles at full size). While the walk runs, a lookup of the swept slot never hits, a fill of that slot is not cached, and MSHRs of that slot that were pending at the request take no more merges and are not cached. A sweep requested during another sweep starts when that one ends.

The tag and data RAMs of every bank carry even parity. A tag RAM word has one parity bit over the way's valid bit, slot and tag, and a data RAM word has one parity bit for each of the 16 entries of 32 bits in its line, so it is 528 bits wide. Each parity bit is generated from the write data of its own word or entry, in the write that stores that word: a fill's install, a clear by the reset walk or the sweep walk, or the way clear described below. No write computes parity over data read back from a RAM.

Stage 1 checks the parity of every way it reads, beside the tag compare and in the same cycle. A way that fails is invalid for that read. A lookup misses on it, a fill's read takes it as the victim first, so the fill of the missing line rewrites it, and a sweep walk writes it back as invalid.

Stage 3 checks the line that a hit read from the data RAM, while the response would be queued. A hit that fails sends no response. In the next cycle the bank writes the way's tag as invalid, and the request goes to the tail of the replay queue, or keeps its place if it was the replayed head. Looked up again it misses, and then merges, allocates or waits for an MSHR as any miss does, and its answer comes from the fill data, never from a second read of the RAM. New misses do not allocate while the failing head keeps its place, so they cannot take its MSHR. The clear takes the tag port, so a fill's read of its set is not issued while stage 2 holds a hit, whose clear could fall in the cycle of the fill's tag write. The sweep walk keeps its cycles, so that its bound holds, and a clear that would meet a read or write of the walk is dropped. Only a lookup issued before the walk began can meet it, and the way is then cleared when its line is hit again. A clear is also dropped when the fill of the same cycle writes that way. None of these checks adds a stage. A data RAM bit that stays wrong therefore costs one refetch for each hit of its line, and every request is still answered with the line from DRAM.

A read counts one error for each way whose tag fails, because each way is a RAM of its own, and one error for a line whose data fails, whatever the number of failing entries. Every L2 parity error is corrected, so the uncorrected count is always zero. The parity ports of ``txd_l2`` are:

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_par_inject``
     - in
     - Armed injection from the control unit. When its kind is ``PAR_L2_TAG`` or ``PAR_L2_DATA``, its unit names the bank and its index names the word, the next write to that word stores wrong parity. The lane field is ignored
   * - ``o_par_injected``
     - out
     - High for one cycle, in the cycle of the write that stored the wrong parity
   * - ``o_par_tag_report[b]``
     - out
     - Tag errors of bank *b*, one cycle after the check: the number of failing ways, and the lowest of them, with index {set, way}
   * - ``o_par_data_report[b]``
     - out
     - Data errors of bank *b*, one cycle after the check: one for a failing line, with the index {set, way, entry} of its lowest failing entry

The status outputs of a bank toward the crossbar are:

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``o_init_done``
     - High from the end of the reset walk. ``o_req_ready`` stays low before it
   * - ``o_sweep_done``
     - High for one cycle when the bank's sweep walk has finished
   * - ``o_stat_miss``
     - High for one cycle for each miss that allocates an MSHR and sends a DRAM read
   * - ``o_stat_mshr_full``
     - High in each cycle in which the replay queue holds a request and no MSHR is free

RAMs
----

Every RAM sits behind one of two wrappers, ``txd_ram_1r1w`` (one read and one write port) and ``txd_ram_1rw`` (one port). A wrapper builds an array of more than 4,096 bits from the ASAP7 platform's macros, tiled in depth and width with the macro kind of least area, and keeps a smaller array in flops. A caller can lower that limit by the parameter ``FLOP_MAX_BITS``. The operand collector's thread arrays and the hot-row banks set it to zero. Each wrapper chooses among these macros:

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macros (words x bits)
   * - ``txd_ram_1r1w``
     - ``fakeregfile_64x64``, ``fakeregfile_32x46``
   * - ``txd_ram_1rw``
     - ``fakeram7_256x256``, ``fakeram7_64x256``, ``fakeram7_2048x39``, ``fakeram7_256x32``, ``fakeram7_64x25``, ``fakeram_32x46``, ``fakeram_512x8``

The platform's 128 x 64 register file is not used, because the router cannot reach its pins without design-rule violations. A 128-word array of 64 bits is therefore built from two 64 x 64 register files. Both forms behave alike at the ports:

* A read returns the word one cycle later, and the output holds until the next read.
* In the 1R1W wrapper, a read in the cycle of a write to the same address returns the old word, and a read in the next cycle returns the new one. The macro leaves a read of the word being written undefined, so the wrapper holds each write for one cycle and answers a read of that address from the held word.

The macro models in ``rtl/lib/macros/`` carry the platform's names and pins, and all share the behavioural model ``txd_macro_model``. They leave the read data unknown after a cycle without a read and on a read of the word being written, as the macros do.

Flows and segments
------------------

The ingress cuts the input into segments, one per packet, allocates 256-byte pages from a free list and writes each 64-byte beat as one row of the payload buffer. The kept bytes of a malformed packet are packed into rows without gaps as they arrive. The bytes that do not yet fill a row wait in a carry register, so every segment is stored as full rows and one last partial row, and its length is exact. A last beat whose bytes complete two rows is held at the input for one cycle while the first of them is written. Row *r* of page *p* is in bank (4p + r) mod 16, so the two rows of a window that crosses a row boundary, or a page boundary, are always in different banks and are read in the same cycle. The requesters of the banks are the ingress write port, the egress read port and two window-fetch ports per cluster. The ingress write always wins its bank and the egress read comes next, while the window ports take turns in a rotating order. A stream moves to a new bank every row, so a window rarely waits. Once the oldest waiting window has waited four cycles, both row ports are held for one cycle so that it is served. A read answers exactly three cycles after it is granted.

The ingress owns the per-flow pending lists in its pending-flow table, which is 4-way set-associative on the flow ID with 4,096 entries. An entry exists while its flow is busy or has pending segments. It holds the head and tail of the flow's list of segment descriptors and the busy flag, which is the segment lock. An arrival appends to the list. If the flow is not busy and its list was empty, the flow enters the start queue, a FIFO with at most one entry per flow. An arrival whose set is full waits and the ingress backpressures. The wait is bounded because entries free as flows finish. The table RAM is split into four banks by the low set bits, and two operations run per cycle when they fall in different banks: an arrival or a start-queue pop on one path, and a segment finish on the other. A segment that fits in one page records that page as its second page as well.

The flow context manager pops the start queue, takes the head segment of that flow, and sets the busy flag. It finds the flow's 32-byte context in its cache or in DRAM and applies the segment's flow_start. It binds the version, sends a segment start record to the match unit and creates one thread per group. Within a cluster a thread goes to the lane with the most free credits, which is the lane with the fewest resident threads, and ties go to the lanes in turn. The search runs in two registered stages on credit counts up to two cycles old, and the exact credit of the chosen lane is checked in the creation cycle, so a lane never holds more than its 32 threads. Because of the older counts, a thread can go to a lane that holds up to four threads more than the least loaded lane of its cluster. When every group has reported its final state, the segment has finished scanning. The manager saves the states, applies flow_end by invalidating the context, and tells the ingress, which clears busy and requeues the flow if its list is not empty. A flow's next segment therefore never starts before its previous one has finished in every group, and flow flags take effect in arrival order. A segment with no groups to scan (length 0, malformed, or a profile with no groups) finishes at once, still in order.

Pages go back to the free list in one of two ways. The inline egress frees each page after the last beat of its segment has left, and the descriptor with it. The lookaside payload is not sent on, so there each page is freed as soon as every group's thread of its segment has moved past it, and the buffer holds only payload still to be scanned. Each segment keeps one position per group of the mask fixed at its start, counted in whole pages left behind, and a free cursor. A thread moves its group's position on by one page when the window that reads the last bytes of a page has returned from the payload buffer. A thread that ends for any reason (finish, read error or table error) moves its group's position to the segment end when its completion marker leaves the cluster. Whenever the lowest position rises, the cursor frees the pages below it in chain order, one page a cycle, and reads each page's link before that page is freed. A segment that starts without threads (no groups, zero length, malformed, or a descriptor or DMA error) has an empty mask, so its cursor runs to the tail at once. The descriptor is freed once its segment record has been written and every thread of the segment has ended, which is also when the last page has gone. The chain is walked once, by the cursor, so no page is freed twice and no link is followed after its page was reused.

The position reports of a cluster pass through one queue, so a thread's page reports always reach the free unit ahead of its end. A window that finishes a page is sent to the payload buffer only while its report has a place reserved, and a completion marker enters the cluster's output only when every page report before it is queued and room is held for its end, so no report is ever dropped. Segment starts are applied ahead of every report, because a segment's threads are created only after its start has been queued.

The context cache is 4-way set-associative with LRU replacement and write-back to a DRAM array indexed by flow ID. A context is pinned while its flow is scanning, has a segment whose done token has not yet left the match unit, or has a context transfer in flight. Flows that only have pending segments are not pinned and may be evicted. The manager tracks every write-back until its response, and a fetch of a flow whose write-back is outstanding is served from the write-back buffer or waits. Context misses are handled out of order across flows. Thread completions never wait behind a start that is blocked on a context miss or on lane credits. To keep that promise, segments finished by their last completion take the finish port ahead of segments that finish unscanned once two of them are waiting.

The tags and way state of a set share one RAM row, which holds for each way the tag, the resident, busy and write-error bits, a count of started segments, a scan parity and the LRU age. The lookup reads the row in the cycle it selects a request, decides hit, fetch, write-back or retry in the next cycle and writes the row a cycle later. The two rows still on their way into the RAM are forwarded, so the lookup takes one request every cycle, even when consecutive requests fall in one set. Write-back responses and the replays of filled misses pass through the same lookup, so the row has a single writer. Drained done tokens and finished segments are counted in RAMs of their own, one row per set, each updated by a read-modify-write with the previous row forwarded. The lookup reads a copy of these counts, which can lag by two cycles, or by three for a drained token because the manager registers each drain as it arrives. A lagging count only keeps a way held a little longer. The group masks of scanning segments are kept the same way, one row per set. The start stages create up to two threads a cycle, one on each half of the clusters (the even clusters and the odd clusters). A thread created alone goes to the half that did not take the last thread created alone, unless that half has no cluster that can take it, and each half serves its clusters that can take a thread in turn, so single threads are spread evenly over all the clusters.

A flow end marks the context invalid when its segment starts rather than when it finishes. Nothing can see the difference, because the scan holds the context until the finish.

When every way of a set is held by a write error, a segment that misses in that set is refused. It borrows a held way whose flow is idle, that is neither scanning nor with a done token in the match unit, for its start record and done token, and the held flow waits until that token has drained. A flow fetches no context while it has refused segments whose tokens have not drained, and its next refused segments borrow the same way, so its tokens stay in order. Up to four ways are lent at a time, and a refused segment that finds no idle held way retries.

Match unit
----------

The match unit keeps, for each flow with a segment in flight and each group index, an in-order list of records in a shared pool. The segment start record arrives before any of the segment's threads exist. It carries the segment sequence number and group mask and resets the flow's group positions. Accept records carry the segment sequence and the segment offset, and this pair is the merge key. An accept record becomes one event per rule ID of the accepting state, resolved by reading the group's match record, and list, through the L2.

The head of group *g*'s list leaves only when, for every other group *h* of the flow, *h*'s head has a later key (or the same key and *h* > *g*), or *h*'s list is empty and *h* has reported a position past it, or *h* has finished the segment. A head whose rule IDs are still being read blocks its flow. Positions are reported by accept records and by each thread's completion marker, which travels behind the thread's accept records on the same path. After the last event of a segment the match unit puts the segment's done token into the flow's ordered stream, and the egress releases the packet only on that token. Tokens of one flow leave in segment order, so release keeps per-flow arrival order even when a short segment finishes scanning before the previous segment's events have left. The egress takes a done token only once every event ahead of it has left on the event stream, and it can hold one token per segment descriptor, so a stalled packet output never stops the event stream.

Rule-ID reads of different flows overlap in up to 32 walkers, while the reads of one flow are chained so that its events leave in order.

The match unit takes one accept record per cycle, whichever flows the records belong to. The flow state is split into two banks by an XOR fold of the context index, and each bank reads, changes and writes the state of one flow per cycle in its record lane. A record is appended to its list and, in the same operation, at most one head of its flow leaves. Taking one head out needs the link of the next entry, which is read from the pool, so a flow whose next head may also leave is handed on to the bank's pop lane. The pop lane takes one flow a cycle and lets one head leave per operation, and it keeps a flow as long as another head may leave. A flow that finds the pop lane taken waits in one of eight hold registers, which send their flows to the pop lane in rotation. Only when all eight are taken does the flow go to the follow-up queue. A queued flow is read again by the record lane in a cycle without a record, or ahead of new records after it has waited 16 cycles. This costs an intake cycle, so the hold registers are sized to keep the queue empty at full intake, even when every record falls in one bank.

.. list-table:: Flow bank stages
   :header-rows: 1

   * - Stage
     - Record lane
     - Pop lane
   * - Select
     - Take a record, an empty segment's token or a queued flow, and read both state RAMs
     - Take the flow that is already in the lane, then the held flow, then a new one
   * - 1
     - Merge the read state with the states in flight, append the record and choose the head that leaves
     - Choose the head that leaves
   * - 2
     - Take the next head from its link, write the whole state, and hand the flow on if another head may leave
     - Take the next head from its link, write the list heads, and keep the flow if another head may leave

The record lane writes the whole flow state into its RAM, and the pop lane writes only the list heads into a second RAM. One flag per flow row tells which RAM holds the newer heads. A flow is never in both lanes at once. A record lane operation on a flow that is in the pop lane, or in a hold register, takes the flow from there and does the pop lane's work itself. Each lane reads its own copy of the pool's links, and both lanes can push a leaving head into the bank's pop queue in one cycle.

The pop queues drain through one pool read per cycle, shared by both banks, which is no faster than the intake. A head therefore never waits for room in its pop queue. Every queued head holds its own pool entry, so each bank's pop queue is as deep as the pool, in two halves of RAM that take alternate entries, each behind a buffer of four entries.

A record of a flow can directly follow the previous record of the same flow, in the same group or another one. Stage 1 then takes the state from the stage 2 register of either lane, or from the state that was written in the cycle before, because the RAMs return the old word in both cases.

A segment start record does not pass through a bank. It marks its flow's row, and the first record of the segment resets the flow's group positions before it is appended. Records of a flow wait while its start record is waiting. A start record whose group mask is empty is the exception, because it appends the segment's done token. It takes a record lane cycle, and it lets the records of its bank go first for up to four cycles.

Reset clears the lanes, the hold registers, the queues and the per-row flags of both banks (state written, start marked, newer heads in the second RAM). The flow state RAMs are not swept, because the first operation on a row after reset finds its flag clear and starts from an empty state.

Every resident thread is guaranteed room for one record: each thread entry owns one reserved pool entry, and each cluster holds credits for a shared part of the pool. A record that finds the thread's reserved entry in use and no shared credit takes its step back as a loser. This holds for a step in S5 and for a step completed by an MSHR wake alike. The wake is not held, so no step waits for room while it keeps a wake register, an MSHR or a fill from the threads behind it. The slowest group of every flow can therefore always report its next position, so the merge cannot deadlock. The match unit returns each pool entry to its owner when the record's last event leaves.

Versions
--------

Two version slots exist. Loading a rule set writes a free slot's group descriptors and profile table and then COMMIT. The commit sequencer loads that slot's byte-class maps into every lane's class RAM and its hot rows into every cluster's hot-row table, both through the L2, then makes the slot active and increments the epoch. New flows bind to the active slot.

At each segment start, a flow bound to the other slot whose byte count since binding has reached BYTE_LIMIT is rebound. Its groups restart at the new slot's start states, the profile may name other groups, and the segment's events and verdict carry the rescan flag. A segment runs under one version from its start to its release.

Each slot counts bound flows, evicted contexts included, and segments between start and release. A slot that is not active retires when both counts reach zero and no parity reload for it is queued or running. The L1 tags of that slot are cleared at once and the L2 tags are swept, after which the slot reads as FREE and the retire interrupt is raised.

Table memory parity
-------------------

Every on-chip RAM that holds a copy of the rule tables carries even parity. Flops (the L1 tags, the group descriptors, the profile table) and the memories that hold flow state (the context cache, the payload buffer, the match unit's pools) are not covered. The parity bits widen the RAMs, and the RAM wrappers tile the wider words as before.

.. list-table::
   :header-rows: 1
   :widths: 18 37 45

   * - Memory
     - Parity bits
     - Written by
   * - L1 data
     - One per 32-bit entry, 16 per line
     - The fill of a line
   * - Hot-row banks
     - One per 32-bit word
     - The COMMIT of the slot, and a reload of the row
   * - Class RAMs
     - One per 6-bit class field, 16 per row and slot
     - The COMMIT of the slot, and a reload of one field
   * - L2 tag RAMs
     - One per way's entry (valid bit, slot and tag)
     - An install into the way, and the reset walk and the sweep when they invalidate it
   * - L2 data RAMs
     - One per 32-bit entry, 16 per line
     - An install into the way

Each parity bit is generated from the write data of its own field and written only under that field's write enable. No write recomputes parity over data that it read back. A COMMIT that writes one slot's class fields, an install into one way or a sweep therefore never hides an error in the fields that it does not write.

Detection and correction
~~~~~~~~~~~~~~~~~~~~~~~~

A slot's tables in DRAM do not change while the slot is in use, so every covered memory holds a clean copy of DRAM and an error is corrected by reading the tables again:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Memory
     - Checked on
     - Correction
   * - L1 data
     - The word a lane reads
     - The step is not committed. The line is invalidated and the step is handled as an L1 miss (it merges or takes an MSHR, and the line is read again from the L2), and the thread wakes with the word of the fill
   * - L2 tag
     - A lookup, beside the tag compare
     - The way is treated as invalid for that lookup, so the request misses and the fill rewrites the way
   * - L2 data
     - The line a hit reads
     - The way's valid bit is cleared at once, and the request goes back through the lookup as a replay entry. It misses there and merges, allocates or waits at the usual stage. Waiters are answered from the fill data, not from a read of the RAM
   * - Hot-row bank
     - The word a lane reads
     - The step is not committed and returns as a loser. The row is marked invalid in that cluster, so its steps go through the L1, and the commit sequencer reloads the row
   * - Class RAM
     - The entry a step reads
     - The step is not committed, and the thread waits out of the ready FIFO, as a miss that finds every MSHR busy does, while the commit sequencer reloads the entry. An entry that fails again after its reload takes the table-error path: the thread ends, the group restarts at its start state and the segment's verdict has the error flag

Every L1 miss, whether a tag miss or a parity conversion, enters the MSHRs at one stage of the loop, the first at which the parity result is known. A lane therefore presents at most one miss a cycle, and a conversion merges with a tag miss to the same line as any two misses do. Waiters are always answered from the data that arrived, so a RAM bit that stays wrong costs a refetch on every use but never loops and never returns wrong data. A parity check does not lengthen the six-cycle loop or the four stages of an L2 bank.

Reloads
~~~~~~~

A cluster sends a reload request (``par_reload_t``: hot row or class entry, slot, group, row, cluster, lane and byte) to the commit sequencer, which holds the requests of all clusters in one queue. The sequencer runs one reload at a time, and only while no COMMIT is running or waiting. A hot-row reload reads the lines of the row (one, two or four, as a COMMIT does) through the L2 and writes them into the table of the cluster that asked. The cluster clears the row's invalid mark once the part that holds the failed word has been written again. A class reload reads the line that holds the byte from the class map of every group of the slot, as a COMMIT does, and writes the byte's row into the class RAM of the one lane that asked, which releases the threads waiting on the entry. Each field of the row gets its parity from the data just read. A COMMIT written while a reload runs is accepted at once and starts when the reload has finished.

A read error on a line of a reload ends it. A class entry is then left unwritten and its waiting threads are released, so their next read fails again and ends the thread with a table error, counted as uncorrected. A hot row stays invalid until the next COMMIT of its slot, while the L1 serves its steps.

A reload must not write a slot that is being retired or loaded again. Retirement of a slot therefore starts only when no reload for it is queued or running, a request for a slot whose retirement has started is dropped when it leaves the queue, and the slot becomes FREE only once the queue holds no request for it.

Counting, capture and injection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each cluster reports its L1 data, hot-row and class errors, and each L2 bank its tag and data errors, once per cycle. A report (``par_report_t``) gives the number of failing reads that were corrected and that were not, and the first failing word by lane, then index. The control unit registers every report on arrival. The counters then add the reports of each kind through a registered adder tree. For the capture, a second register level picks the first reporting unit of each kind, and a third picks the lowest kind, so that PAR_CAPTURE takes the first error of a cycle in the order kind, unit, lane and index with no long path. The parity interrupt is set from the arrival registers.

The control unit drives the armed PAR_INJECT word (``par_inject_t``) to every cluster and to the L2. The unit that writes the matching word stores its parity bit inverted and pulses its injected output, and the armed bit clears on the next clock edge. A unit that pulses a cycle after its write injects nothing more until it sees armed low. One word is written by at most one write in a cycle, so exactly one write takes each injection. You can therefore predict which read will fail and check your error handling against it. The registers, the word encoding and the outcomes of events that meet are given in the Texoma-DFA interface document under Table memory parity.

Flow control
------------

Every internal interface is valid/ready or credit based, and nothing is dropped under backpressure. A stalled output fills the payload buffer, and then the ingress deasserts TREADY. Events and packets leave on separate streams with their own queues, so a stalled packet output does not stop the event stream, and a stalled event output holds only the packets of segments whose events have not all left.

Statistics
----------

The control unit keeps every statistics counter beside the register decode. Each unit registers its own increments (a lane count per cluster and cycle, a bit per L2 bank, a bit from the DRAM master or the egress), and control registers them once more on arrival, so no path crosses the die in one cycle. The per-cluster counters add these arrival registers directly. For the sums, a second register level adds the clusters in pairs and the L2 banks in fours, and the final two-input add feeds the counter's own increment register. A sum therefore trails the per-cluster counters that it adds up by two cycles. The table error counts keep their direct path from the clusters, because they also raise interrupts.

A cluster reports a no-ready-warp cycle when any of its lanes holds a thread entry that is not free and no lane issues. It reports a hot-row hit for each lane that the hot-row table served in S4 and whose step is taken in S5. A lane that loses a hot-row bank, or whose step is taken back in S5 or at a wake, is reported with the losers. A lane that ends a step in S5 and another at a wake in one cycle reports both. An L2 bank reports a cycle in which its replay queue holds a request and no MSHR is free. The DRAM master reports a cycle in which a read waits because no tag that it may use is free (the shared tags for L2 reads, any tag for context reads).

Protocol models
---------------

The miss, fill and wake rules and the context fetch and write-back rules were model-checked before the L1 and MSHR RTL was written. The models and what they leave out are described in the Texoma-DFA protocol models document. Their writers had to decide the following, and the RTL follows each rule:

* MSHRs are keyed by line and version slot, so a thread never completes with a line of the other slot.
* The tag is valid before the first waiter wakes, and an MSHR frees only after its last waiter has its word.
* An error fill is not cached, and every waiter whose wake is taken completes with the error.
* A request that meets the fill of its line in the bank's fill cycle loses and replays. If it joined instead, the join could be recorded after the MSHR's last wake and the thread would never wake.
* A fetch of a context whose write-back is still outstanding is served from the write-back buffer, because a read can pass a write in the fabric.
* A write error keeps the context resident, and a read error restarts the flow from its start states.

Reset
-----

Reset clears all control state. Valid bits that live in RAM are cleared by a sweep after reset, and free lists are initialised by counters. The context cache keeps its way state, counts and group masks in RAMs of eight banks by set, and the sweep writes one row of every bank per cycle. No port accepts a transfer until every sweep has finished. The first COMMIT after reset clears the DRAM context array before it loads the class maps, so that contexts left valid from before the reset are never resumed. The class RAMs and the hot-row table are not cleared. No step runs before a COMMIT has loaded its slot, and a COMMIT rewrites every row that its slot uses.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Budget
     - Figure
   * - Issue slots
     - 4 x 32 = 128 lane steps per cycle
   * - Throughput target
     - 62.5 useful steps per cycle (100 Gb/s with two groups per flow)
   * - Payload in and out
     - 64 bytes per cycle peak each, 31.25 bytes per cycle at 100 Gb/s
   * - DRAM reads
     - 128 reads of 64 bytes over 200 cycles, at most 41 bytes per cycle
   * - Lookaside payload reads
     - 256 beats of 64 bytes over 200 cycles of host latency, at most 82 bytes per cycle
   * - Payload residence
     - 2,048 pages. At a mean segment of 782 bytes (3.55 pages) Little's law allows the slower group at most 14.9 cycles per byte from arrival to release, so the step loop's share must stay near 10
   * - Window fetch
     - One window per 16 steps, about 1 to 1.4 per cycle per cluster, within two ports
   * - Hot rows
     - 2 per group and slot, 16 KiB per cluster. With L1-resident tables, useful steps fill at least 70% of the issue slots
   * - Timing
     - 2.5 ns per stage at the slow corner, where a 32-bit add takes 1.1 ns

Performance conditions
----------------------

The throughput and utilization budgets hold for the traffic and memory below. They are measured over a window of 100,000 cycles that opens after 20,000 cycles of traffic.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Value
   * - Flows
     - 2,048 active flows. Each segment belongs to a flow drawn at random from them
   * - Groups
     - Two groups per flow
   * - Segments
     - 64 to 1,500 bytes of random payload, lengths drawn evenly
   * - Matches
     - 1% of the payload bytes lie inside planted matches. Whole rule strings are planted in a random share of the segments
   * - Rule groups for throughput
     - 31,000 to 34,000 states per group, built from content rules of 8 to 64 bytes. Most rules are literals over printable text with letters in either case, and some carry a digit class or a wildcard of one or two bytes
   * - Rule groups for utilization
     - Tables that fit in L1
   * - DRAM
     - 200 cycles of read latency and 64 bytes per cycle (25.6 GB/s at 400 MHz)
