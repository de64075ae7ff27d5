Protocol models
===============

The miss path of the transition pipeline and the context write-back of the flow context manager are protocols whose ordering and replay rules carry the correctness of a scan, so both are model-checked in Murphi. Four models sit in ``model/``:

.. list-table::
   :header-rows: 1

   * - Model
     - Kind
     - Covers
   * - ``txd_miss_msg.m``
     - messages
     - L1 miss, L2 request, DRAM read, fill and wake, across clusters
   * - ``txd_ctx_msg.m``
     - messages
     - Context fetch, eviction and write-back of one flow
   * - ``txd_ctx_cycle.m``
     - cycle by cycle
     - The context cache lookup over its set row, with the drained-token count and its lagging copy
   * - ``txd_l1_cycle.m``
     - cycle by cycle
     - One cluster's L1 pipeline from issue to write-back, with its tags, MSHRs, fill and wake engine

A message model checks the protocol as the units exchange it, in any order the channels allow, and a message that a state does not expect is an error. A cycle model checks how a pipeline reads the protocol state in one stage and writes it in a later one. The L1 model follows the registers of ``txd_xpipe``, ``txd_l1`` and ``txd_mshr`` as they are built. The lookup model is written from the specification of the context cache alone. No model covers the flow banks of the match unit, whose record and pop lanes also read a flow's state in one stage and write it two stages later. Their order is checked by the match unit's own testbench and by the top-level scoreboard.

Running the models
------------------

You run every model with ``make model`` from the repository root. Each model is translated by rumur (Debian package ``rumur``) into a C checker, compiled with ``-O2 -mcx16`` and run with two threads and a five-minute limit. A model that needs longer must be cut down, and this document then says what it leaves out. The models are not part of CI, so run them after you change the miss path or the context manager.

Fields that a state does not use (a waiter's MSHR number when the waiter is idle, a way's tag when the way is invalid) are undefined in every model. Keep it that way when you add a field, because a stale value in an idle field multiplies the state count without adding behavior.

Liveness in rumur means that from every reached state a state with the given property can be reached. The checker also reports a deadlock when no rule can change the state.

Results
~~~~~~~

The figures below come from one ``make model`` run with rumur 2025.02.02 on the shared development machine, with a load average near 2.5 on eight cores at its start. The time is the checker's own report and grows with the load. The whole run, with translation and compilation, took 3 minutes 34 seconds. The cycle model of the L1 spends about 115 of its 158 seconds in the final liveness check, which sweeps the stored states until no more of them can be proved. The same model took 169 seconds in a run at a load average near 12. Before the lost wake was added it reached 536,238 states in 114 seconds, and in 296 seconds at a load average near 30, so expect it to reach the five-minute limit on a machine that busy.

.. list-table::
   :header-rows: 1

   * - Model
     - State size
     - States
     - Rules fired
     - Time
     - Result
   * - ``txd_ctx_cycle.m``
     - 71 bits
     - 11,392
     - 118,040
     - 1 s
     - no error
   * - ``txd_ctx_msg.m``
     - 45 bits
     - 444
     - 1,164
     - below 1 s
     - no error
   * - ``txd_l1_cycle.m``
     - 204 bits
     - 925,149
     - 2,190,285
     - 158 s
     - no error, every cover point reached
   * - ``txd_miss_msg.m``
     - 148 bits
     - 830,440
     - 4,836,148
     - 39 s
     - no error, every cover point reached

The context message model had 412 states and 1,084 rules fired before the flow end moved to the segment start and the write retry after a flow end was added. The miss model had 126,408 states and 642,020 rules fired before the lost wake was added. An earlier run of that model had reported 131,816 states and 711,980 rules fired, a count that did not repeat with two threads or with one, and the cause was not found.

Miss, fill and wake messages
----------------------------

``txd_miss_msg.m`` has two clusters of two lanes, one line in two version slots, one L1 MSHR per cluster, and one step per thread in each round. The threads of a round are spread over both slots. Each channel (L1 to L2, L2 to L1, L2 to DRAM, DRAM to L2) holds at most one message per cluster, line and slot, and channels deliver in any order, which covers DRAM reads that return out of order. The L1 and the L2 can evict a valid line at any time, and DRAM answers each read good or failed.

Any wake, with good data or with the error, can be lost because its thread found no room for its match record. The waiter bit is cleared as for a wake, and the MSHR frees once its last waiter is gone. The thread is idle again with its step not taken, and it issues the step again on its slot. The step can then hit, join an MSHR that a later miss has allocated, or miss and allocate an MSHR, which reads the line again.

The model checks the following:

* Every parked thread has its waiter bit, and every waiter bit belongs to a parked thread.
* An idle MSHR has no waiters, and no more than ``L1_MSHRS`` are busy.
* An unfilled L1 MSHR always has its line on the way, and so does a busy L2 MSHR.
* No second request or response is sent for one MSHR, and no response arrives without one.
* A step never completes with the data of the other slot.
* A step completes at most once in its round. A second completion takes the thread's step count out of its range, which the checker reports as an error.
* Every round of steps finishes (liveness).

Cover points show that a step issued again after a lost wake hits, joins and allocates, and that a wake with the error is lost. A flag per thread marks such a step for these cover points. The flag takes no part in the checks, but it keeps states apart that would otherwise be equal, so the model reaches about six times as many states as without it (132,632).

Three faults planted on copies of the model were each caught by an invariant: a lost wake that keeps its waiter bit, one that leaves its thread parked, and one that frees the MSHR and drops the other lane's waiter with it.

The writer of the model had to decide these rules, and the specification must state them:

* L1 and L2 MSHRs are keyed by line address and version slot.
* The fill sets the tag valid before any waiter wakes.
* An MSHR frees only after its last waiter has been woken.
* An error fill is not cached, and every waiter completes its step with the error.

The model leaves out pipeline timing, bank conflicts, more than one line, the match unit and commit ports of the L2, and the AXI read-tag pool. A miss that finds no free MSHR waits until one frees rather than losing and issuing again. A miss that arrives after its line's fill, while the MSHR still wakes its waiters and the line is not valid (after an error fill or an eviction), also waits here until the MSHR frees, whereas the RTL requests the line again (see the rules taken from the RTL below). A step issued again after a lost wake waits in the same way. The record pool, the shared credits and the lanes' record queues appear only as the free choice to lose a wake.

Context fetch and write-back
----------------------------

``txd_ctx_msg.m`` follows one flow's context. Its value counts finished segments modulo three, and zero stands for an invalid context. The context is invalid, being fetched or valid in the cache, and it can be dirty or held by a write error. At most one write-back is in flight. Reads and writes travel on separate channels and may pass each other, as AXI reads and writes do, and each DRAM access can fail. A segment that ends its flow marks the context invalid when it starts, and its finish leaves the context invalid.

The model checks that a segment never starts on a stale context, that a scanning context is resident, that the newest value is always in the cache, in the write-back buffer or in DRAM, that no response arrives without its request, and that a segment can always start again (liveness).

The writer had to decide these rules, and the specification must state them:

* A fetch of a context whose write-back is still outstanding is served from the write-back buffer or waits for the write response, never from DRAM before the response. The model may hold the fetch back, so it reaches both.
* A write error keeps the context resident and held with its error flag until the flow ends.
* A write error on the context of a flow that has already ended does not hold it. The context stays dirty in the cache and is written again at its next eviction.
* A read error restarts the flow from its start states.

The model leaves out the second flow that shares a 64-byte line, sets and ways of the context cache, holding a context while its done tokens drain, the segment that finishes at once when every way of its set is held, and the pending-segment list. The lookup over the set row is covered by the next model. While a fetch is outstanding the data invariant is not checked.

Context lookup, cycle by cycle
------------------------------

``txd_ctx_cycle.m`` fires one rule per clock edge, as the L1 model does. The lookup selects one request a cycle (a segment start, the replay of a filled miss or a write response) and reads the set row, decides in the next cycle and writes the row in the cycle after that. The two rows on their way into the RAM are forwarded, which covers every write that the read missed, so the decide stage always sees the row as the decision of the cycle before left it. The model therefore keeps the row RAM and the one row being written. The done tokens that each way has drained are counted in a RAM of their own, and the lookup reads a copy of that count which is two cycles old when it is read and three when the decision uses it. In any cycle the rest of the chip can finish a scanning segment, drain a done token, return a fetch and answer a write-back, good or failed.

.. list-table::
   :header-rows: 1

   * - Item
     - Size
   * - Flows
     - 3, all in one set
   * - Ways of the set
     - 1
   * - Counts
     - Modulo 4
   * - Done tokens of a way in the match unit
     - At most 2
   * - Lag of the count copy at the read
     - 2 cycles

The specification leaves these rules open, and the model takes them as follows:

* A way is pinned while its count of started segments differs from the copy of its drained count, while a transfer is in flight, or while it is held by a write error. A scanning segment is started and not yet drained, so one compare covers the scan and the done tokens.
* The started and drained counts of a way carry on when the way takes a new flow. A started count that restarts at zero breaks the count invariant.
* A miss takes a free way and fetches into it. Otherwise it writes back the least recently used way that is not pinned, or the other one, and retries. The way is used again only after its write response has passed the lookup. A start that finds its own flow's way busy retries, which is how a fetch waits for an outstanding write-back.
* The replay of a filled miss starts the segment that missed.
* A failed write-back leaves the way resident and held. A segment that ends the flow releases it when the segment starts.

The model checks these properties:

* A flow holds at most one way, and a scanning way is resident and holds its flow.
* No way is written back while its flow scans or has a done token in the match unit.
* The started count minus the drained count, modulo the count range, equals the scan plus the done tokens of the way.
* A start meets only a way of its own flow, a fill meets a way that waits for it, and a write response meets a way that writes back.
* Every flow can start a segment again (liveness).

Each property was seen to fail on a copy of the model with one planted fault: a decide stage that reads the RAM without the forwarded rows, a victim check that ignores the pin, a started count that restarts when a way takes a new flow, and counts modulo 3, which cannot hold a scan and two tokens. The lagging copy is safe at these sizes. Note that the specification gives neither the width of these counts nor a bound on the done tokens of one context, and the counts must be wider than the number of segments of one context that can be started and not yet drained, or a way is released early.

The model leaves out a second way, because two ways with three flows run past the time limit, and with one way the LRU choice and the check that a flow holds one way are not exercised. It also leaves out more than one set, the finished-segment count and scan parity, the group masks, refused segments and the lending of held ways, the write-back buffer (a start waits for the write response instead), fetch read errors, which change the context but not the row, and reset with its sweep.

L1 pipeline, cycle by cycle
---------------------------

``txd_l1_cycle.m`` fires one rule per clock edge and moves every stage at once. Every register loads from the values it had before the edge, as in the RTL. The rule also makes the choices that the rest of the chip makes: which ready thread each lane issues and on which line, whether the L2 offers a response this cycle and whether it failed, and whether the wakes of the cycle are lost.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Size
   * - Lanes
     - 2 (lane 0 runs two threads, lane 1 runs one)
   * - L1
     - 1 bank, 1 set, 2 ways
   * - MSHRs
     - 2
   * - Lines and slots
     - 3 pairs: line 0 in both slots and line 1 in slot 0
   * - Steps
     - 1 per thread in each round, and the next round starts when every thread is done

A line's data is modeled as its (line, slot) pair, and a failed response carries a value that belongs to no line.

Registers and tables
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Model state
   * - S0 output, S1
     - Issue flops and address stage, per lane valid and thread entry
   * - S2
     - Bank arbitration with rotating priority and same-word broadcast; winner's line and slot, per lane valid and served
   * - S3
     - Way state (invalid, pending, valid), tag with slot, MSHR number of a pending way, data, LRU bit; the registered outcome, MSHR number and read data
   * - S4
     - Result per lane (hit, lost or parked, with the word)
   * - S5
     - Write-back in the front, which completes, retries or parks the thread, and takes the lane's wake, which completes the step or is lost
   * - MSHRs
     - State (free, pending, waking), line, slot, way, request pending; one waiter record per lane and thread entry
   * - Fill and wake
     - Line request register, the L2's accepted requests and offered response, fill register, wake engine, per-lane wake register

Properties
~~~~~~~~~~

The model checks these invariants and assertions:

* An issued step is in exactly one stage, and a result arrives only for an issued step.
* A parked step has exactly one waiter record or wake, and a wake arrives only for a parked thread.
* A waiter points at a busy MSHR of its own line and slot.
* At most one unfilled MSHR exists per line and slot, and a line is in at most one way.
* A pending way and its MSHR agree on line, slot and way, and a fill writes only a way that is pending on it.
* An unfilled MSHR has its line on the way, and no MSHR sends a second request or takes a fill without a request out.
* A valid way holds its own line's data, and every hit and every wake without the error returns the data of the thread's line and slot.
* Every round of steps finishes (liveness), so no parked thread is left without its wake.

A lost wake leaves the thread's line and slot in place, so the step that is issued again is the same step. The invariants above then hold it to one stage, one waiter record or wake, and one completion.

Cover points count how often the windows that the RTL must get right are reached: two lanes sharing a word, a miss lost to two pending ways or to busy MSHRs, a request meeting the fill of its line in S3, an error fill, a second thread of one lane parking on the same MSHR, a request in S2 or S3 for the line whose MSHR frees in that cycle, and a wake lost with the error, while its line is valid, while its line is not in the L1, and while its line is pending again on a new MSHR. Each was reached at least 2,000 times in the run above.

Whether a step issued again after a lost wake takes each path can only be seen with a flag per thread, which makes the model too large for the time limit. A copy with that flag was run through its state search without the liveness check (7,082,897 states, no error). It showed that such a step hits, joins, allocates, allocates while an MSHR of its line still wakes its other waiters, and loses its bank to a fill, and that a step whose error wake was lost allocates again and can complete with the error of its second read.

Every property was seen to fail on a copy of the model with one planted fault, where needed with the properties that would fail first switched off. The faults include a tag compare that ignores the slot, a fill that leaves its bank open to reads, an MSHR freed when its fill arrives, a waiter that is never retired, and misses of one slot that never allocate. The last one breaks only the liveness property. A lost wake that leaves its thread parked and a lost wake that stays in its wake register each break the invariant on waiter records and wakes.

Rules taken from the RTL
~~~~~~~~~~~~~~~~~~~~~~~~

The model follows the decisions the RTL takes, and the specification must state each of them:

* The MSHR lookup goes through the L1 tags. A miss reserves its victim way as pending, and the way holds the MSHR number, so a later miss of that line joins through the tag. The victim is never a pending way, so a miss whose set has both ways pending is lost, in addition to the lost misses that find every MSHR busy.
* At most one MSHR is allocated per cluster and cycle, and other misses of that cycle are lost.
* A fill owns its bank for one cycle, and the access it displaces is lost, whether a hit, a join or a miss.
* The fill sets the way valid in its own cycle, and the wake engine starts in the next cycle. It wakes one waiter per lane per cycle, lowest thread entry first.
* An MSHR frees in the cycle its last waiter is loaded into a wake register, because that register already holds the word. The front takes every wake in the next cycle, and never holds one.
* A wake that finds no room for the thread's match record is lost. The thread returns to the ready threads with its step not taken and issues the step again, and the MSHR has already freed or frees as usual.
* One fill is in progress at a time. The next fill waits in the fill register until the wake engine is idle, and the L2 response is held meanwhile.
* An error fill sets the way back to invalid. A miss of that line afterwards allocates a new MSHR and requests the line again, even while the failed MSHR still wakes its waiters, so two busy MSHRs can hold one line and slot for a few cycles. Only one of them is ever unfilled. A step whose error wake was lost is one such miss. The same can happen after a good fill whose line is evicted before all its waiters are woken, but that takes a third MSHR, so the model does not reach it.

The fill's hold on its bank is what keeps waiters from being lost. If the bank stayed open, a request that joins in the fill cycle would be recorded one cycle later, and the wake engine could drain the MSHR's only earlier waiter and free it in that same cycle. The cases below are the counterexamples the model produced, and the tests of the transition pipeline must reach each of them.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - Join meets the fill
     - Lane 0 misses line A, and the MSHR's fill reaches the bank in the cycle when lane 1's request for line A is in S3.
     - Lane 1 is lost, issues again and hits. The MSHR frees after lane 0's wake, and no waiter remains.
   * - Miss after an error fill
     - Two threads of lane 0 park on line A. The L2 returns an error, and lane 1 misses line A while the second waiter of lane 0 is still queued.
     - Both lane 0 threads complete with the error. Lane 1 allocates a second MSHR and completes with good data when it arrives.

What the cycle model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cycle model was cut down to finish within the time limit. It leaves out these parts:

* More than one bank, so the allocation limit never chooses between banks.
* More than one set and word offsets within a line. Lanes on the same line always ask for the same word.
* A third MSHR. With two, no response can wait for the wake engine, because the L2 has nothing else to offer.
* Backpressure on line requests. The L2 takes one every cycle, so the request arbiter always has at most one request and its pointer is left out.
* The L1 clear of a retiring slot and reset in mid-traffic.
* The record pool, the shared credits and the lanes' record queues, which appear only as the free choice to lose the wakes of a cycle. Every wake of that cycle is lost, so one lane losing its wake while the other lane's wake completes in the same cycle is left out. A copy of the model with a choice per lane reached 927,408 states, 2,259 more than this model, hit no further cover point and took 205 and 252 seconds in two runs, where this model took 169 seconds at a similar load.
* A lane's third thread and a thread's later steps.
