Texoma-DFA interface
====================

This document gives what you see at the ports and registers of the block, fully enough to build a testbench or a driver from it. The design behind the ports is described in the Texoma-DFA specification. Every figure is the full-size default of the package ``txd_pkg``.

Clock and reset
---------------

The block runs on one clock, ``i_clk``, at 400 MHz. The reset ``i_rst_n`` is synchronous and active low. There is no other clock or reset.

Reset clears all control state. RAM contents are not cleared, so the valid bits of the pending-flow table, the context cache and the L2 tags are swept after reset, and so are the context cache's pin counts, write-error holds and LRU ages. From the first rising edge of ``i_clk`` with ``i_rst_n`` low until the sweep has finished, no port accepts a transfer: TREADY, AWREADY, WREADY, ARREADY, RREADY and BREADY are low, and no output valid is asserted. The block is ready at most 2,200 cycles after ``i_rst_n`` goes high, and ``STATUS.ready`` reads 1 from then on. The context cache is ready CTX_ENTRIES / 32 + 1 cycles after ``i_rst_n`` goes high (257 cycles at full size), so the free lists of the ingress set this figure. The AXI4-Lite port accepts its first transfer in the cycle the block becomes ready.

The packet input stays closed (TREADY low) after the block is ready, until the first COMMIT has completed. The first COMMIT after a reset also clears the flow context array in DRAM, because a reset does not clear DRAM and a context left valid from before the reset would otherwise be resumed with the wrong rule set.

The AXI4 DRAM port must be reset together with the block, so that the fabric holds no response for a request issued before the reset. The block keeps RREADY and BREADY low while in reset and never matches a response to a request from before the reset.

Ports of ``txd_inline_top``
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 6 8 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_s_axis_tvalid``, ``o_s_axis_tready``
     - in, out
     - 1
     - Packet input handshake
   * - ``i_s_axis_tdata``
     - in
     - 512
     - Packet bytes, byte *i* of a beat in bits [8i+7:8i]
   * - ``i_s_axis_tkeep``
     - in
     - 64
     - Byte enables, contiguous from bit 0
   * - ``i_s_axis_tlast``
     - in
     - 1
     - Last beat of a packet
   * - ``i_s_axis_tuser``
     - in
     - 28
     - Input sideband, sampled on the first beat of a packet
   * - ``o_m_axis_tvalid``, ``i_m_axis_tready``
     - out, in
     - 1
     - Packet output handshake
   * - ``o_m_axis_tdata``, ``o_m_axis_tkeep``, ``o_m_axis_tlast``
     - out
     - 512, 64, 1
     - Released packet bytes
   * - ``o_m_axis_tuser``
     - out
     - 64
     - Flow ID and verdict, the same on every beat of a packet
   * - ``o_ev_axis_tvalid``, ``i_ev_axis_tready``
     - out, in
     - 1
     - Match event handshake
   * - ``o_ev_axis_tdata``
     - out
     - 128
     - Match event record
   * - ``o_ev_axis_tlast``
     - out
     - 1
     - Always 1, one record per transfer
   * - ``o_m_axi_*``, ``i_m_axi_*``
     - 
     - 
     - AXI4 master to DRAM: 7-bit IDs, 40-bit addresses, 512-bit data
   * - ``i_s_axil_*``, ``o_s_axil_*``
     - 
     - 
     - AXI4-Lite register slave: 16-bit addresses, 32-bit data
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, ``|(INT_STATUS & INT_ENABLE)``

The AXI4 master carries the channels AW (id, addr, len, size, burst, valid, ready), W (data, strb, last, valid, ready), B (id, resp, valid, ready), AR (id, addr, len, size, burst, valid, ready) and R (id, data, resp, last, valid, ready). Every transfer is a single 64-byte beat: len 0, size 6, burst INCR, and an address aligned to 64 bytes. Reads with different IDs may complete in any order, and at most 128 reads are outstanding. RRESP or BRESP other than OKAY is an error.

The AXI4-Lite slave carries AW (addr, valid, ready), W (data, strb, valid, ready), B (resp, valid, ready), AR (addr, valid, ready) and R (data, resp, valid, ready). A read takes three cycles from the address handshake.

Packet input
------------

One AXI4-Stream packet is one segment of one flow. A flow is a TCP connection as seen by the reassembly ahead of the block, and its segments arrive in stream order. Beat *k* of a packet carries bytes 64k to 64k+63 of the segment.

.. list-table:: Input TUSER, sampled on the first beat
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [19:0]
     - flow_id
     - Flow ID, 0 to 2^20 - 1, below 2^CTX_FLOWS
   * - [25:20]
     - svc
     - Service class, indexes the profile table when the flow starts
   * - [26]
     - flow_start
     - The segment starts a new flow with this ID. A live flow with this ID is ended first, and its slot's flow count drops
   * - [27]
     - flow_end
     - The flow ends after this segment

TKEEP must be contiguous from bit 0, and only the last beat may be partial. The following packets are still accepted and released in their flow's order:

* A zero-length packet is one beat with TKEEP all zero and TLAST. It is a legal segment of length 0. It takes its place in the flow's order, applies its flow_start and flow_end, runs no scan and is released as one beat with TKEEP zero. It is counted in CNT_ZERO_LEN. Use it to end a flow that closes without payload.
* A malformed packet has a beat whose TKEEP is not contiguous from bit 0, or a partial beat before TLAST. The bytes of each beat up to its highest set TKEEP bit are kept as received, holes included, and the kept bytes of all its beats are joined in order into a segment of the kept length. The packet is not scanned, applies its flow flags, advances the flow's byte offset by its kept length, and is released with the malformed flag. It is counted in CNT_MALFORMED and raises INT_MALFORMED.
* An oversize packet has more than 65,535 bytes. The first 65,535 bytes are kept and scanned, the rest are discarded, and the packet is released with the truncated flag. It is counted in CNT_OVERSIZE.

The service class of a flow is taken from the segment that started it. Later segments' svc fields are ignored. Every segment advances its flow's byte offset, and its byte count since binding, by its kept length, whether it is scanned or not, except a segment released unscanned because its context set is held by write errors.

Packet output
-------------

Every accepted packet leaves on the packet output exactly once, after its scan and all its events. The bytes of the segment leave in order, 64 per beat. Every beat but the last is full, and the last beat has TKEEP set for its bytes only, contiguous from bit 0. A malformed packet therefore leaves in another beat layout than it arrived in (beats with TKEEP 0xFF, all ones and 0x3 keep 74 bytes, which leave as a full beat and a beat with TKEEP 0x3FF).

.. list-table:: Output TUSER
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [19:0]
     - flow_id
     - Flow ID of the packet
   * - [35:20]
     - match_count
     - Events of the segment, saturating at 65,535
   * - [36]
     - err
     - A table read error, table error, match-record read error or context error touched the segment
   * - [37]
     - rescan
     - The flow was moved to the active rule set at this segment
   * - [38]
     - truncated
     - The packet was oversize and cut to 65,535 bytes
   * - [39]
     - malformed
     - The packet was malformed and was not scanned
   * - [55:40]
     - epoch
     - Epoch of the slot given in the slot field
   * - [56]
     - slot
     - The slot that the flow is bound to for the segment, and its epoch, whether the segment is scanned or not. A segment released unscanned because its context set is held by write errors carries the active slot
   * - [63:57]
     - 
     - Zero

Match events
------------

Each rule group of a flow walks the flow's bytes in order. When the walk enters an accepting state after byte *k* of a segment, one event is produced for each rule ID of that state.

.. list-table:: Event record on ``o_ev_axis_tdata``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - rule
     - Rule ID, 0xFFFF when the match record could not be read
   * - [19:16]
     - group
     - Rule group ID
   * - [35:20]
     - seg_offset
     - End of the match in the segment, exclusive (k + 1)
   * - [55:36]
     - flow_id
     - Flow ID
   * - [87:56]
     - flow_offset
     - End of the match in the flow, exclusive, modulo 2^32
   * - [103:88]
     - epoch
     - Epoch of the rule set
   * - [104]
     - rescan
     - The segment is the first after the flow moved to a new rule set
   * - [105]
     - slot
     - Version slot
   * - [127:106]
     - 
     - Zero

Ordering
--------

The following orders hold, and no other order is promised.

* Segments of one flow are scanned one at a time in arrival order, and released in arrival order. A flow's next segment never starts before every group of the previous one has finished.
* Events of one flow leave in nondecreasing (segment, seg_offset) order. Among events with the same key, the group position that comes first in the flow's profile entry leaves first, and the rule IDs of one accepting state leave in the order of its match list.
* Every event of a segment leaves no later than the first beat of that segment's packet. The two outputs are independent streams, so an event may leave after later packets of other flows. A stalled packet output does not stop the event stream, and a stalled event output holds only the packets of segments whose events have not all left.
* Events and packets of different flows have no order between them.

Each group's DFA state at the end of a segment is its start state for the flow's next segment, so a match can straddle segments.

DRAM formats
------------

All multi-byte values in DRAM are little-endian. The block only reads the tables, class maps and match records, and writes only the context array.

Transition table
~~~~~~~~~~~~~~~~

A group's table has 2^state_bits rows of 2^row_shift entries of 32 bits. The table base must be aligned to the table size, 2^(state_bits + row_shift + 2) bytes, so the entry for a state and a byte class is read at ``base | state << (row_shift + 2) | class << 2``.

.. list-table:: Transition entry
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [23:0]
     - next_state
     - Next state; a value of 2^state_bits or more is a table error
   * - [24]
     - accept
     - The next state accepts at least one rule
   * - [25]
     - list
     - The next state's match record is a list
   * - [31:26]
     - 
     - Must be zero

Byte-class map
~~~~~~~~~~~~~~

Each group has a map of 256 bytes, aligned to 64 bytes. Byte *b* of the map holds the class of input byte value *b* in its low six bits, and its top two bits are ignored. A class of 2^row_shift or more is a table error when a step meets it, whatever the state.

Match records
~~~~~~~~~~~~~

The record of an accepting state *s* is the 32-bit word at ``match_base + 4s``. If the entry's list bit is 0, the rule ID is record[15:0]. If it is 1, record[31:24] is a count and record[23:0] is an even byte offset, and the rule IDs are ``count`` 16-bit words at ``match_base`` plus that offset. A count of zero gives no event. Rule IDs are 0 to 0xFFFE. 0xFFFF marks a record that could not be read and must not appear in a match record or list.

Flow contexts
~~~~~~~~~~~~~

The block keeps one 32-byte context per flow at ``CTX_BASE + 32 * flow_id``. The array holds 2^CTX_FLOWS contexts. The block writes contexts back when it evicts them from its cache and clears the whole array at the first COMMIT after reset, so you only allocate the memory. Its layout is given for debugging.

.. list-table:: Context
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - valid
   * - [1]
     - version slot
   * - [2]
     - rescan pending
   * - [3]
     - context error
   * - [9:4]
     - service class
   * - [12:10]
     - group count
   * - [31:16]
     - next segment sequence number
   * - [63:32]
     - bytes since the flow was bound to its slot, saturating
   * - [95:64]
     - flow byte offset, modulo 2^32
   * - [191:96]
     - four 24-bit group states, group index 0 in the low bits
   * - [207:192]
     - four 4-bit group IDs
   * - [255:208]
     - zero

Registers
---------

Registers are 32 bits wide at 32-bit aligned addresses, address bits [1:0] are ignored and byte strobes are honoured. A read or write of an unmapped address, a write to a read-only register and every refused write return SLVERR and set INT_STATUS.reg_err. A refused write has no effect.

.. list-table:: Register map
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ID
     - RO
     - 0x54584401
     - Block identifier
   * - 0x0004
     - CONFIG
     - RO
     - build
     - [7:0] clusters, [15:8] lanes per cluster, [23:16] log2 of the L2 bank size in bytes, [31:24] log2 of the context cache entries
   * - 0x0008
     - STATUS
     - RO
     - 0
     - See below
   * - 0x000C
     - EPOCH
     - RO
     - 0
     - [15:0] epoch of the last successful COMMIT
   * - 0x0010
     - SLOT_EPOCH
     - RO
     - 0
     - [15:0] epoch of slot 0, [31:16] epoch of slot 1
   * - 0x0014
     - COMMIT
     - WO
     - 
     - [0] slot to commit. Reads as 0
   * - 0x0018
     - INT_STATUS
     - RW1C
     - 0
     - Interrupt causes, write 1 to clear
   * - 0x001C
     - INT_ENABLE
     - RW
     - 0
     - Interrupt enables, same bits
   * - 0x0020
     - BYTE_LIMIT
     - RW
     - 0x00100000
     - Bytes after which a flow on the old rule set moves to the active one
   * - 0x0024
     - WARP_CTRL
     - RW
     - 0x01000018
     - [5:0] switch threshold in lanes, [31:16] oldest-first bound in cycles
   * - 0x0028
     - CTX_BASE_LO
     - RW
     - 0
     - Context array base [31:6], bits [5:0] read as zero, writable before the first COMMIT only
   * - 0x002C
     - CTX_BASE_HI
     - RW
     - 0
     - [7:0] context array base [39:32], writable before the first COMMIT only
   * - 0x0030
     - CTX_FLOWS
     - RW
     - 20
     - [4:0] log2 of the number of contexts, 1 to 20, writable before the first COMMIT only, a larger value is refused and 0 must not be written
   * - 0x0034
     - ERR_FLOW
     - RO
     - 0
     - [19:0] flow of the last context read error, [31] set once any has been latched
   * - 0x0038
     - FLOW_ADJ
     - WO
     - 
     - [0] slot: subtract one from that slot's bound-flow count, refused when the count is zero. Reads as 0
   * - 0x0040
     - SLOT0_FLOWS
     - RO
     - 0
     - Flows bound to slot 0
   * - 0x0044
     - SLOT1_FLOWS
     - RO
     - 0
     - Flows bound to slot 1
   * - 0x0048
     - SLOT0_SEGS
     - RO
     - 0
     - Segments of slot 0 between start and release
   * - 0x004C
     - SLOT1_SEGS
     - RO
     - 0
     - Segments of slot 1 between start and release
   * - 0x0050
     - PAR_CAPTURE
     - RW1C
     - 0
     - First table memory parity error, see Table memory parity
   * - 0x0054
     - PAR_INJECT
     - RW
     - 0
     - Parity error injection, see Table memory parity
   * - 0x0100 + 4n
     - CNT[n]
     - RO
     - 0
     - Statistics counters, n = 0 to 28, see Counters. 0x0174 to 0x017F are unmapped
   * - 0x0180 + 0x20c + 4k
     - CCNT[c][k]
     - RO
     - 0
     - Statistics counters of cluster *c*, c = 0 to 3 and k = 0 to 7, see Counters
   * - 0x0200 to 0x02FF
     - Ring registers
     - 
     - 
     - Registers of the lookaside variant, see Ring registers. Unmapped in the inline variant
   * - 0x0300 + 8m + 4u
     - PCNT[m][u]
     - RO
     - 0
     - Parity error counters of memory kind *m*, m = 0 to 4, corrected (u = 0) and uncorrected (u = 1), see Table memory parity. 0x0328 to 0x03FF are unmapped
   * - 0x1000 + 0x400s + 0x40g
     - GROUP[s][g]
     - RW
     - 0, except HOT_KEY
     - Group descriptor *g* of slot *s*, ten words, writable while slot *s* is FREE
   * - 0x2000 + 0x100s + 4p
     - PROFILE[s][p]
     - RW
     - 0
     - Profile entry *p* of slot *s*, writable while slot *s* is FREE

.. list-table:: STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [0]
     - ready
     - Reset sweep done
   * - [1]
     - active_valid
     - A slot is active
   * - [2]
     - active_slot
     - The active slot
   * - [4:3]
     - slot0_state
     - 0 FREE, 1 LOADING, 2 ACTIVE, 3 RETIRING
   * - [6:5]
     - slot1_state
     - Same encoding
   * - [7]
     - commit_busy
     - A COMMIT is in progress
   * - [8]
     - input_open
     - The packet input is open
   * - [9]
     - commit_err
     - The last COMMIT was refused or failed, cleared by the next accepted COMMIT
   * - [10]
     - ctx_clear_busy
     - The context array is being cleared
   * - [11]
     - reload_busy
     - A hot-row or class-entry reload is queued or running, see Table memory parity

.. list-table:: INT_STATUS and INT_ENABLE
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - commit_done: a COMMIT completed and its slot is active
   * - 1
     - commit_fail: a read error during the class-map or hot-row load failed a COMMIT
   * - 2
     - retire: a slot retired and is FREE
   * - 3
     - table_read_err: an AXI read error on a table line or match record
   * - 4
     - table_err: a next state beyond its group's state bits, or a class beyond its group's row
   * - 5
     - ctx_read_err: an AXI read error on a context
   * - 6
     - ctx_write_err: an AXI write error on a context
   * - 7
     - malformed: a malformed packet
   * - 8
     - invalid_ctx: a segment without flow_start found no valid context
   * - 9
     - reg_err: a register access returned SLVERR
   * - 10
     - ring: the completion interrupt of the lookaside variant, see Completion ring
   * - 11
     - ring_err: a descriptor, payload or completion error, or a length error, of the lookaside variant
   * - 12
     - parity: a table memory parity error was found, corrected or not

.. list-table:: Group descriptor words (offset within GROUP[s][g])
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - TBL_BASE_LO
     - Table base [31:2], bits [1:0] read as zero
   * - 0x04
     - TBL_BASE_HI
     - [7:0] table base [39:32]
   * - 0x08
     - TBL_CFG
     - [4:0] state_bits, 1 to 24; [10:8] row_shift, 0 to 6; [21:16] L1 bank of the line that holds the table base (see Memory kinds and words), read-only. A slot must not be committed with other values
   * - 0x0C
     - START_STATE
     - [23:0] start state
   * - 0x10
     - CLASS_MAP_LO
     - Class map address [31:6], bits [5:0] ignored
   * - 0x14
     - CLASS_MAP_HI
     - [7:0] class map address [39:32]
   * - 0x18
     - MATCH_BASE_LO
     - Match record base [31:2], bits [1:0] read as zero
   * - 0x1C
     - MATCH_BASE_HI
     - [7:0] match record base [39:32]
   * - 0x20
     - HOT_KEY
     - [5:0] bank key of the start row; [13:8] bank key of the hot row. Reset value: the start row's key is 4g + s and the hot row's key is 4g + 2 + s
   * - 0x24
     - HOT_STATE
     - [23:0] hot state; [31] valid. Reset value 0

Each cluster keeps two rows of every group of both slots in its hot-row table: the row of the start state, and the row of the hot state while HOT_STATE.valid is set. Steps from these states are served from the table and never read DRAM, and the COMMIT of the slot loads the rows (see below). Name as hot state the state in which most bytes of the group rest, usually the state that a dot-star rule reaches after its prefix. A hot state equal to the start state is allowed and has no effect.

The word of class *c* in a row is in hot-row bank ``c ^ key``. Lanes that ask for different words in one bank in the same cycle are served one at a time, so give rows whose dominant classes often meet in one cycle keys that keep those classes apart. The reset keys are different for every row of one slot, even in slot 0 and odd in slot 1, so classes 0 and 1 of all the rows of one slot are in different banks.

A profile entry holds the groups of a service class: [3:0] group 0, [7:4] group 1, [11:8] group 2, [15:12] group 3 and [18:16] the count, 0 to 4. A write with a count above 4 is refused. A flow whose profile count is 0 is not scanned, and its packets are released in order with no events. A group may be named more than once. Each position is then walked and reported as a group of its own, and events with the same key leave in position order.

.. list-table:: Counters
   :header-rows: 1

   * - n
     - Counter
   * - 0
     - Segments accepted
   * - 1
     - Bytes accepted: per beat, up to the highest set TKEEP bit, discarded oversize bytes included
   * - 2
     - Segments released
   * - 3
     - Events sent
   * - 4
     - Useful lane steps: steps that completed without a table read error or table error. A step whose match record could not be read still counts
   * - 5
     - Lanes issued
   * - 6
     - L1 misses
   * - 7
     - Losers: steps not taken, such as steps that lost a bank conflict or found no match pool entry or queue place, MSHR wake-ups included
   * - 8
     - Misses refused for want of an MSHR
   * - 9
     - L2 misses
   * - 10
     - Cycles with TVALID high and TREADY low
   * - 11
     - Table read errors: steps ended by a read error, and accepts whose match record or list could not be read
   * - 12
     - Table errors: steps ended by a next state beyond the state bits or by a class beyond the row
   * - 13
     - Context read errors
   * - 14
     - Context write errors: failed write attempts. A context whose write failed after its flow ended is written again at its next eviction, and each attempt counts
   * - 15
     - Malformed packets
   * - 16
     - Oversize packets
   * - 17
     - Zero-length packets
   * - 18
     - Segments that found no valid context
   * - 19
     - Window fetches
   * - 20
     - Context cache misses
   * - 21
     - Context write-backs: context writes after the clear, failed ones included
   * - 22
     - Flows moved to a new rule set
   * - 23
     - Output held: cycles in which the receiver holds an output. In the inline variant, a cycle counts once if the packet output, the event output or both have TVALID high and TREADY low. For the lookaside variant see Ring registers
   * - 24
     - No ready warp: cycles, summed over clusters, in which a cluster holds at least one thread and issues no warp. A cluster holds a thread while any of its thread entries is not free
   * - 25
     - L2 MSHRs full: cycles, summed over the eight L2 banks, in which a request waits for an MSHR at a bank, that is, the bank's replay queue holds at least one request and none of the bank's 16 MSHRs is free. A request in the replay queue can still turn out to be a hit when it is looked up again
   * - 26
     - DRAM read tags exhausted: cycles in which the DRAM master has a read to issue and every read tag that the read may use is in use. L2 reads may use 120 of the 128 tags, and context reads may use all 128
   * - 27
     - Hot-row hits: steps served by the hot-row table, summed over clusters
   * - 28
     - Cycles since reset. It counts every cycle after reset ends, so the issue slots of an interval are 32 times the number of clusters times the change of CNT[28]

Every counter is 32 bits wide, wraps, is read-only and is cleared only by reset. Counters that are kept per cluster are also readable one cluster at a time as CCNT[c][k]. A cluster that the build does not have reads 0 in all of its CCNT words, and the access returns OKAY.

.. list-table:: Cluster counters
   :header-rows: 1

   * - k
     - Counter of cluster *c*
   * - 0
     - Useful lane steps, as CNT[4]
   * - 1
     - Lanes issued, as CNT[5]
   * - 2
     - L1 misses, as CNT[6]
   * - 3
     - Losers, as CNT[7]
   * - 4
     - Misses refused for want of an MSHR, as CNT[8]
   * - 5
     - Hot-row hits, as CNT[27]
   * - 6
     - No-ready-warp cycles, as CNT[24]
   * - 7
     - Window fetches, as CNT[19]

Each of CNT[4] to CNT[8], CNT[19], CNT[24] and CNT[27] is the sum over the clusters of the cluster counter that names it in the table above. CNT[9] and CNT[25] are sums over the L2 banks.

An event appears in its counter at most 8 cycles after it happens. The sums pass through a registered adder tree, so a summed counter trails the cluster counters that it adds up by 2 cycles. When the block has had no traffic for 64 cycles, every counter is exact and each sum equals its parts. CNT[28] has a fixed lag, so the difference of two reads is the number of cycles between the two samples.

A step is a hot-row hit when its state is the start state of its group, or the group's HOT_STATE while HOT_STATE.valid is set, and its class is below the row size (2^row_shift). A class at or above the row size is a table error and is never a hit. A hit is counted once per step, when the step completes. A step that loses a hot-row bank conflict, or that the table serves but that is taken back for want of a match pool entry or a queue place, is counted in CNT[7] and becomes a hit when it completes on a later issue. An MSHR wake-up that finds no match pool entry or queue place is counted in CNT[7] too, and its thread issues the step again, which can miss again and count once more in CNT[6]. A hit whose next state is beyond the group's state bits is still a hit, and it is counted in CNT[12] and not in CNT[4]. Steps completed by an MSHR wake-up are never hits. A step of a row that is marked invalid after a parity error is served by the L1 and is not a hit.

Loading a rule set
------------------

A version slot is FREE, LOADING, ACTIVE or RETIRING. To load a rule set:

1. Write the transition tables, class maps and match records into DRAM.
2. Write the group descriptors and profile table of a FREE slot.
3. Write COMMIT with that slot. Before the first COMMIT after a reset, also write CTX_BASE and CTX_FLOWS.

The block then clears the context array if this is the first COMMIT since reset, reads the 16 class maps of the slot into every lane, reads the hot rows of the slot into every cluster, makes the slot ACTIVE, makes the previously active slot RETIRING, increments EPOCH, records it as the slot's epoch and raises commit_done. The packet input opens after the first successful COMMIT.

A hot row is read from the lines that hold its first 2^row_shift entries: one line for a row of up to 16 entries, and two or four lines for 32 or 64 entries. The start row of every group is read, and the hot row only when HOT_STATE.valid is set. Rows of groups that no profile names are read too, so their table base and start state must point to readable memory.

If a read of a class map or of a hot-row line returns an error, the COMMIT fails: the slot returns to FREE, the previously active slot stays active, EPOCH is unchanged, STATUS.commit_err is set and commit_fail is raised. A COMMIT of a slot that is not FREE, or while a COMMIT is in progress, is refused with SLVERR and STATUS.commit_err.

New flows bind to the active slot. When a segment of a flow bound to the other slot starts and the flow has received at least BYTE_LIMIT bytes since it was bound, the flow moves to the active slot: its groups are taken from the active slot's profile for its service class, every group restarts at its start state, the count restarts at zero, and every event and the verdict of that segment carry the rescan flag. A segment runs under one slot from its start to its release.

A RETIRING slot retires when no flow is bound to it, no segment of it is between start and release and no parity reload for it is queued or running (see Table memory parity). Its L1 and L2 lines are invalidated, it becomes FREE and retire is raised. If a context read error leaves a flow count too high (see below), FLOW_ADJ corrects it.

Table memory parity
-------------------

Every on-chip RAM that holds a copy of the rule tables stores an even parity bit with each word that it checks: each 32-bit entry of the L1 data RAMs, the hot-row table and the L2 data RAMs, each way's entry of the L2 tag RAMs, and each 6-bit class field of the class RAMs. The tables in DRAM do not change while their slot is in use, so the block corrects an error by reading the tables again, as the specification describes for each memory. A corrected error changes no result. The one error that cannot be corrected is a class entry that fails again after it has been reloaded, and the step that reads it is handled as a table error.

The block counts every read that fails its check in PCNT, keeps the first error in PAR_CAPTURE and sets INT_STATUS.parity. A read counts once, however many lanes it serves, and several reads can fail in one cycle.

Memory kinds and words
~~~~~~~~~~~~~~~~~~~~~~

PAR_CAPTURE and PAR_INJECT name a word by its memory kind *m*, its unit (the cluster, or the L2 bank), a lane and an index:

.. list-table::
   :header-rows: 1
   :widths: 5 12 12 25 46

   * - m
     - Kind
     - Unit
     - Lane
     - Index
   * - 0
     - L1 data
     - Cluster
     - Lowest lane that read the word
     - [13:8] L1 bank, [7:5] set, [4] way, [3:0] entry within the line
   * - 1
     - Hot row
     - Cluster
     - Lowest lane that read the word
     - [11:6] hot-row bank, [5] slot, [4:1] group, [0] row
   * - 2
     - Class
     - Cluster
     - Lane of the class RAM
     - [12] slot, [11:8] group, [7:0] byte
   * - 3
     - L2 tag
     - L2 bank
     - 0
     - [S+1:2] set, [1:0] way
   * - 4
     - L2 data
     - L2 bank
     - 0
     - [S+5:6] set, [5:4] way, [3:0] entry within the line

Index bits above the highest field are zero. *S* is the number of L2 set bits, CONFIG[23:16] - 8 (9 at full size). The entry within a line is bits [5:2] of the entry's byte address, and the line address is the byte address shifted right by 6. The place of a line is:

* L1 bank: bit *b* is the XOR of the line address bits *i* with *i* mod 6 = *b*. L1 set: line address bits [2:0].
* L2 bank: bit *b* is the XOR of the line address bits *i* with *i* mod 3 = *b*. L2 set: line address bits [S+2:3].
* Way: a fill takes the lowest invalid way of its set, so the first line filled into an empty set is in way 0. An L2 fill takes a way whose tag fails its parity check ahead of an invalid one.
* Hot-row bank of class *c*: ``c ^ key``, where *key* is the row's field of HOT_KEY.

Parity registers
~~~~~~~~~~~~~~~~

.. list-table:: PAR_CAPTURE (0x0050)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - index
     - Index of the word
   * - [20:16]
     - lane
     - Lane
   * - [23:21]
     - unit
     - Cluster or L2 bank
   * - [26:24]
     - kind
     - Memory kind *m*
   * - [31]
     - valid
     - An error has been captured. Write 1 to clear

PAR_CAPTURE keeps the first error found after valid was last cleared, and later errors are only counted. When several errors are found in one cycle, it takes the lowest by kind, then unit, then lane, then index. Writing 1 to bit 31 clears the whole register to zero, and a write with bit 31 clear has no effect. Read the register again after clearing it, because an error found while the clearing write is applied is captured at once.

.. list-table:: PAR_INJECT (0x0054)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [26:0]
     - word
     - kind, unit, lane and index, laid out as in PAR_CAPTURE
   * - [30]
     - done
     - Read-only. The armed injection has taken place. Cleared by the next accepted write
   * - [31]
     - armed
     - Write 1 to arm, 0 to cancel. Clears itself when the injection takes place

To inject an error, write PAR_INJECT with the word and armed set. From the cycle after the write, the next write of that word into its RAM stores the parity bit inverted, armed clears and done sets. The kind, unit and index must match. The lane must match for the class kind only, and the other kinds ignore it. The block finds the error on the next read of the word, exactly as it finds a real one, and counts every read that fails until the word is written again. The writes that can take an injection are:

.. list-table::
   :header-rows: 1

   * - Kind
     - Writes of a word
   * - L1 data
     - The fill of a line into its way, which writes all 16 entries
   * - Hot row
     - The COMMIT of the slot, in every cluster, and a reload of the row in the cluster that found the error
   * - Class
     - The COMMIT of the slot, in every lane, and a reload of the entry in its lane
   * - L2 tag
     - The install of a line into the way, and the writes that invalidate the way: the reset walk, the sweep of a retiring slot and the clear after an L2 data error in the way
   * - L2 data
     - The install of a line into the way

While armed reads 1, only a write that clears armed is accepted, and it cancels the injection. A write whose strobes leave out byte 3 keeps armed as it was, so it is refused while armed. A write that arms an injection with a kind above 4 is refused too. An injection whose unit the build does not have never takes place and stays armed until you cancel it.

.. list-table:: Parity counters
   :header-rows: 1

   * - Register
     - Counts
   * - PCNT[m][0]
     - Reads of kind *m* that failed their check and were corrected
   * - PCNT[m][1]
     - Reads of kind *m* that failed their check and were not corrected. Only class entries that fail again after their reload are counted here, so PCNT[0][1], PCNT[1][1], PCNT[3][1] and PCNT[4][1] stay 0

The parity counters behave like the other counters: 32 bits wide, wrapping, read-only and cleared only by reset. An error appears in its counter at most 8 cycles after it is reported.

Reloads
~~~~~~~

A hot row or class entry that fails its check is reloaded from the slot's tables in DRAM by the commit sequencer. Requests from all clusters wait in one queue, and the sequencer runs them one at a time whenever no COMMIT is running. STATUS.reload_busy is set while a reload is queued or running. A slot does not read as FREE while a reload for it is queued or running. A reload whose slot has begun to retire, that is, no flow is bound to it, none of its segments is between start and release and its L1 and L2 lines are being invalidated, is dropped.

A read error on a line of a reload ends the reload. For a class entry, the entry is not written and the steps waiting on it are released. Their next read of the entry fails again, so each ends its thread as a table error (CNT[12], table_err) and counts in the uncorrected class counter. For a hot row, the row stays invalid in that cluster, and its steps are served by the L1 until the next COMMIT of the slot.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Condition
     - Outcome
   * - AXI read error on a table line
     - The step completes with an error and the group's walk ends for the segment. The group restarts at its start state at the flow's next segment, and the verdict has err. CNT[11], table_read_err
   * - Next state beyond the group's state bits
     - Handled like a table read error. CNT[12], table_err
   * - Class of 2^row_shift or more, from a hot state or any other state
     - Handled like a table read error, and no table entry is read. CNT[12], table_err
   * - AXI read error on a match record or list
     - One event with rule 0xFFFF, and the verdict has err. CNT[11], table_read_err
   * - AXI read error on a context
     - The flow restarts on the active slot at its start states, with the service class of the arriving segment and a flow offset of 0, and the verdict has err. It is not counted as a segment that found no valid context. ERR_FLOW latches the flow ID because the flow's earlier slot is unknown. CNT[13], ctx_read_err
   * - AXI write error on a context
     - The context stays in the cache, with its error flag, until the flow ends. Every segment of the flow that starts after the error has err in its verdict. CNT[14], ctx_write_err
   * - Every way of a context set held by write errors
     - A segment that needs a context in that set is released unscanned, in order, with err. Its verdict carries the active slot and its epoch, its flow flags are not applied, and its flow's context is left as it was
   * - AXI read error during the class-map or hot-row load
     - The COMMIT fails, as described above
   * - Segment without flow_start and no valid context
     - The flow starts as if flow_start were set. CNT[18], invalid_ctx
   * - Parity error in a table memory
     - Corrected by reading the tables again, see Table memory parity. PCNT[m][0], PAR_CAPTURE, parity
   * - Class entry that fails its parity check again after its reload
     - Handled like a next state beyond the state bits. CNT[12], table_err, PCNT[2][1], PAR_CAPTURE, parity

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Two segments of one flow
     - The later one waits in the block until the earlier one has finished in every group, then starts with the saved states
   * - A segment of a flow whose context is being written back
     - The context is taken from the write-back buffer or after the write completes, never from a stale DRAM copy
   * - Several lanes reading one table word
     - All of them are served in the same cycle
   * - Several lanes reading one table line, different words
     - Served one word per cycle, the order is free
   * - Several misses to one table line, from one or several clusters
     - One DRAM read, every requester gets the line
   * - COMMIT while segments run
     - Running segments finish and are released on their own slot; segments that start after the COMMIT completes use the new slot if their flow is new or has received at least BYTE_LIMIT bytes
   * - Two register writes to one address
     - Applied in the order the AXI4-Lite port accepted them
   * - INT_STATUS write-one-to-clear in the same cycle as a new event of the same cause
     - The bit stays set
   * - PAR_CAPTURE clear in the same cycle as a new parity error
     - The new error is captured and valid stays set
   * - Several parity errors in one cycle
     - Each failing read is counted. PAR_CAPTURE takes the lowest by kind, then unit, then lane, then index
   * - PAR_INJECT armed on a class or hot-row word of a slot that a COMMIT loads
     - The COMMIT's write of the word takes the injection. The slot becomes ACTIVE with the wrong parity bit, and the first step that reads the word finds the error and has it reloaded
   * - PAR_INJECT armed on a word that a reload writes
     - The reload's write takes the injection. A class entry then fails again and takes the table-error path. A hot row is marked invalid and reloaded again
   * - PAR_INJECT armed on a class or hot-row word of a RETIRING or FREE slot
     - Retirement writes neither the class RAMs nor the hot-row table, so the injection stays armed until the next COMMIT of that slot writes the word
   * - PAR_INJECT armed on an L2 tag word while a slot retires
     - The sweep's write takes the injection if it invalidates that way, and otherwise the next install into the way does
   * - PAR_INJECT written while armed, leaving armed set
     - Refused with SLVERR and reg_err. The armed injection stays as it was
   * - PAR_INJECT written with armed clear in the cycle the armed word is written
     - The injection takes place, armed reads 0 and done reads 1
   * - Reload requested while a COMMIT runs
     - The reload waits and runs after the COMMIT completes or fails
   * - COMMIT written while a reload runs
     - The COMMIT is accepted and STATUS.commit_busy is set. The load starts when the reload has finished
   * - Reload of a slot whose retirement has begun
     - Dropped. The slot becomes FREE only once no reload for it is queued or running

Lookaside variant
-----------------

The lookaside top level, ``txd_lookaside_top``, shares the core of the inline variant and replaces the three AXI4-Stream interfaces with descriptor rings in host memory. You post 32-byte descriptors to a submission ring and write its tail register. The block reads each descriptor and its payload over its own AXI4 master, scans the payload as one segment exactly as an inline packet, and writes its event records and one segment record to a completion ring. Everything above about scanning, events, versions and errors holds for the lookaside variant, with a descriptor in place of a packet.

Ports of ``txd_lookaside_top``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ports are those of ``txd_inline_top`` without ``i_s_axis_*``, ``o_s_axis_*``, ``o_m_axis_*``, ``i_m_axis_*``, ``o_ev_axis_*`` and ``i_ev_axis_*``, plus the DMA master below. The DMA master has the channels and signal names of the DRAM master with ``m_dma`` in place of ``m_axi``.

.. list-table::
   :header-rows: 1
   :widths: 28 6 8 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_m_dma_awid``, ``o_m_dma_arid``, ``i_m_dma_bid``, ``i_m_dma_rid``
     - out, out, in, in
     - 6
     - Transaction IDs
   * - ``o_m_dma_awaddr``, ``o_m_dma_araddr``
     - out
     - 40
     - Byte addresses, aligned to 64 bytes
   * - ``o_m_dma_awlen``, ``o_m_dma_arlen``
     - out
     - 8
     - Beats minus one
   * - ``o_m_dma_awsize``, ``o_m_dma_arsize``
     - out
     - 3
     - Always 6 (64 bytes)
   * - ``o_m_dma_awburst``, ``o_m_dma_arburst``
     - out
     - 2
     - Always INCR
   * - ``o_m_dma_awvalid``, ``i_m_dma_awready``, ``o_m_dma_arvalid``, ``i_m_dma_arready``
     - out, in
     - 1
     - Address handshakes
   * - ``o_m_dma_wdata``, ``o_m_dma_wstrb``, ``o_m_dma_wlast``
     - out
     - 512, 64, 1
     - Write data
   * - ``o_m_dma_wvalid``, ``i_m_dma_wready``
     - out, in
     - 1
     - Write data handshake
   * - ``i_m_dma_bresp``
     - in
     - 2
     - Write response
   * - ``i_m_dma_bvalid``, ``o_m_dma_bready``
     - in, out
     - 1
     - Write response handshake
   * - ``i_m_dma_rdata``, ``i_m_dma_rresp``, ``i_m_dma_rlast``
     - in
     - 512, 2, 1
     - Read data
   * - ``i_m_dma_rvalid``, ``o_m_dma_rready``
     - in, out
     - 1
     - Read data handshake

The DMA master uses three IDs. Every burst is INCR with 64-byte beats and never crosses a 256-byte address boundary. RRESP or BRESP other than OKAY is an error.

.. list-table:: DMA master transactions
   :header-rows: 1

   * - ID
     - Use
     - Burst
     - Outstanding at most
   * - 0 (read)
     - Descriptor fetch
     - 1 to 4 beats, two descriptors per beat
     - 8 bursts
   * - 1 (read)
     - Payload
     - 1 to 4 beats
     - 128 bursts and 256 beats
   * - 2 (write)
     - Completion records
     - 1 beat with one record, WSTRB selects its 32 bytes
     - 16 writes

Reads with one ID return in order, as AXI4 requires, and beats of ID 0 and ID 1 may interleave. With 256 payload beats in flight, the payload reads can keep the stream into the core at its peak of 64 bytes a cycle for payloads of several lines and host read latencies up to about 250 cycles. The block keeps RREADY and BREADY high once the packet input has opened, so it never stalls a response. The DMA port must be reset together with the block, as the DRAM port. In reset and until the first COMMIT has completed, the DMA master issues nothing and keeps RREADY and BREADY low. The registers of the rings are open as soon as the block is ready, so you can set the rings up before the first COMMIT.

Submission ring
~~~~~~~~~~~~~~~

The submission ring holds 2^SQ_SIZE descriptors of 32 bytes from SQ_BASE. Entry *i* is at ``SQ_BASE + 32i``. The ring is empty when SQ_HEAD equals SQ_TAIL, so at most 2^SQ_SIZE - 1 descriptors can be posted. To post descriptors, write them at SQ_TAIL and the following entries, then write SQ_TAIL with the index after the last one, modulo the ring size. A write of SQ_TAIL with a value at or above the ring size is refused.

The block fetches the posted entries in bursts of whole 64-byte lines and advances SQ_HEAD past each descriptor whose read has returned without error. A line holds two entries, so a read can also cover an entry that is not posted yet, and that entry is ignored until it is fetched again after you post it. An entry before SQ_HEAD has been read and can be written again. The block keeps fetching while SQ_TAIL differs from the entry it will read next and it has room for the descriptors. When the payload buffer, the descriptor pool or the pending-flow table is full, the block stops reading descriptors and payload until room frees, and no descriptor is dropped.

.. list-table:: Descriptor
   :header-rows: 1

   * - Bits
     - Field
   * - [39:0]
     - Payload address, any byte alignment
   * - [71:40]
     - Payload length in bytes
   * - [91:72]
     - Flow ID, below 2^CTX_FLOWS
   * - [97:92]
     - Service class
   * - [98]
     - flow_start
   * - [99]
     - flow_end
   * - [127:100]
     - Ignored
   * - [191:128]
     - Cookie, returned in every record of the segment
   * - [255:192]
     - Ignored

Bit *b* of a descriptor is bit *b* mod 8 of the byte at its address plus *b*/8. The flow fields have the meaning of the inline TUSER fields. A length of zero is legal and behaves as a zero-length inline packet, so it can carry flow_end. It is counted in CNT[17]. The payload of a descriptor is read once, and the block does not write it.

Completion ring
~~~~~~~~~~~~~~~

The completion ring holds 2^CQ_SIZE records of 32 bytes from CQ_BASE. For every descriptor, the block writes one event record per event of its segment and then one segment record, at CQ_TAIL and the following entries. The records of one flow are written in the ring order of its descriptors, and the events within a segment in the order given under Ordering. Records of different flows have no order between them.

Each record carries a phase bit. Records of the first pass through the ring after a reset, or after a write of CQ_SIZE, have phase 1, and the phase flips at each wrap. Clear the ring to zero before use, read records at CQ_HEAD while their phase is the one you expect, and write CQ_HEAD to return entries. The block writes a record only while the ring has a free entry, that is while CQ_TAIL + 1 differs from CQ_HEAD modulo the ring size. A full ring stalls the match unit's output, and no record is dropped or overwritten. A write of CQ_HEAD with a value at or above the ring size is refused.

.. list-table:: Completion record
   :header-rows: 1

   * - Bits
     - Event record
     - Segment record
   * - [0]
     - Phase
     - Phase
   * - [1]
     - 0
     - 1
   * - [63:2]
     - Zero
     - Zero
   * - [127:64]
     - Cookie of the segment
     - Cookie of the segment
   * - [255:128]
     - The 128-bit event record of the inline variant
     - [147:128] flow ID, [163:148] match count, [164] err, [165] rescan, [166] len_err, [167] dma_err, [183:168] epoch, [184] slot, [255:185] zero

The segment record's fields have the meaning of the inline output TUSER fields. len_err and dma_err are described under Lookaside errors. A segment is released, for the slot counts and CNT[2], when its segment record is taken by the W channel. Its pages are returned earlier, as the scan of every group moves past them, and its descriptor once it is released and every thread of it has ended. PAGES_FREE counts the payload pages on the free list, and it reads 2,048 whenever no segment is held in the block.

A record counts as written when its write response has returned, whatever the response. The block counts the records written since the completion interrupt (INT_STATUS bit 10) was last raised. The interrupt is raised when the count reaches CQ_IRQ[15:0], or when CQ_IRQ[31:16] x 64 cycles have passed since the count left zero, and either raise sets the count to zero. A zero in either field disables that trigger.

Lookaside errors
~~~~~~~~~~~~~~~~

Every error below raises INT_STATUS bit 11 (ring_err) once and increments its counter in RING_CNT.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Condition
     - Outcome
   * - Read error on a descriptor burst
     - The descriptors of the beat that failed, and every descriptor after them, are not taken. SQ_HEAD stays at the first of them, RING_STATUS.sq_stopped is set and the block fetches no more descriptors. Descriptors already taken complete normally. Write 1 to RING_STATUS.sq_stopped to fetch again from SQ_HEAD. RING_CNT[1] counts each stop
   * - Read error on a payload burst
     - The segment is not scanned and completes in its flow's order with no event and a segment record with dma_err. Its flow flags are applied, and the flow's byte offset advances by its length, as for a malformed inline packet. RING_CNT[2] counts each such segment
   * - Write error on a completion record
     - The record is not written again, and its ring entry is used. The block goes on with the next record. RING_CNT[3]. Note that the entry keeps what it held before, which can carry the phase you expect, so treat this error as fatal for the completion ring and set the ring up again
   * - Length above 65,535
     - The payload is not read. The segment is not scanned and completes in its flow's order with no event and a segment record with len_err. Its flow flags are applied, and the flow's byte offset does not advance. It is not counted in CNT[16] or CNT[17]. RING_CNT[4]

An unscanned segment leaves its flow's group states as they were, unless the segment starts the flow or moves it to the active rule set, as described under Loading a rule set. The segment record's err bit reports context and table errors as in the inline verdict, independently of len_err and dma_err.

Ring registers
~~~~~~~~~~~~~~

The lookaside variant maps these registers in the window from 0x0200 to 0x02FF. In the inline variant every address of the window is unmapped. The ring setup registers (SQ_BASE, SQ_SIZE, CQ_BASE and CQ_SIZE) are writable only while RING_STATUS.idle is 1, and a write at another time is refused. A write of SQ_SIZE or CQ_SIZE with a value outside 4 to 16 is refused.

.. list-table:: Ring registers
   :header-rows: 1
   :widths: 12 22 8 12 46

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x0200
     - SQ_BASE_LO
     - RW
     - 0
     - Submission ring base [31:6], bits [5:0] read as zero
   * - 0x0204
     - SQ_BASE_HI
     - RW
     - 0
     - [7:0] submission ring base [39:32]
   * - 0x0208
     - SQ_SIZE
     - RW
     - 4
     - [4:0] log2 of the entries, 4 to 16. A write also sets SQ_HEAD and SQ_TAIL to 0 and clears RING_STATUS.sq_stopped
   * - 0x020C
     - SQ_TAIL
     - RW
     - 0
     - [15:0] entry after the last posted descriptor
   * - 0x0210
     - SQ_HEAD
     - RO
     - 0
     - [15:0] next entry the block will take
   * - 0x0214
     - RING_STATUS
     - RW1C
     - 1
     - See below
   * - 0x0220
     - CQ_BASE_LO
     - RW
     - 0
     - Completion ring base [31:6], bits [5:0] read as zero
   * - 0x0224
     - CQ_BASE_HI
     - RW
     - 0
     - [7:0] completion ring base [39:32]
   * - 0x0228
     - CQ_SIZE
     - RW
     - 4
     - [4:0] log2 of the entries, 4 to 16. A write also sets CQ_HEAD and CQ_TAIL to 0 and the phase of the next record to 1
   * - 0x022C
     - CQ_HEAD
     - RW
     - 0
     - [15:0] next entry you will read
   * - 0x0230
     - CQ_TAIL
     - RO
     - 0x00010000
     - [15:0] next entry the block will write, [16] phase of that record
   * - 0x0234
     - CQ_IRQ
     - RW
     - 0x00000001
     - [15:0] records per interrupt, [31:16] longest wait in units of 64 cycles
   * - 0x0238
     - PAGES_FREE
     - RO
     - 0
     - [11:0] payload buffer pages on the free list, 2,048 once the block is ready and whenever no segment is held
   * - 0x0240 + 4n
     - RING_CNT[n]
     - RO
     - 0
     - Ring counters, 32 bits, wrapping

.. list-table:: RING_STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [0]
     - idle
     - SQ_HEAD equals SQ_TAIL or sq_stopped is set, no descriptor read is outstanding, and every descriptor taken has had the write response of its segment record. Read-only
   * - [1]
     - sq_stopped
     - A descriptor read error stopped the fetch. Write 1 to clear it and fetch again
   * - [2]
     - cq_full
     - A record is waiting for a free completion entry. Read-only

.. list-table:: Ring counters
   :header-rows: 1

   * - n
     - Counter
   * - 0
     - Descriptors taken from the submission ring
   * - 1
     - Stops on a descriptor read error
   * - 2
     - Segments with a payload read error
   * - 3
     - Completion record writes with an error response
   * - 4
     - Descriptors with a length above 65,535
   * - 5
     - Completion records written with an OKAY response

In the lookaside variant the block counters keep their meaning with a descriptor in place of a packet. CNT[0] counts descriptors taken, CNT[1] counts their lengths (zero for a length error), CNT[2] counts segment records taken by the W channel, CNT[3] counts event records, and CNT[10] counts cycles in which a payload beat waits for the ingress. CNT[23] counts cycles in which the egress has a record to write and the completion ring is full, or AWVALID or WVALID of the ring master is high with its READY low. CNT[15] and CNT[16] stay at zero.

Lookaside requests that meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - SQ_TAIL written while a descriptor burst is being fetched
     - The burst is unchanged, and the new entries are fetched by a later burst
   * - CQ_HEAD written while a record waits for a free entry
     - The record is written once the new CQ_HEAD has taken effect
   * - sq_stopped cleared while descriptor reads are still outstanding
     - The block fetches again from SQ_HEAD once every outstanding descriptor read has returned
   * - A descriptor read error in a burst while an earlier burst is outstanding
     - The earlier burst's descriptors are taken. The ring stops at the first descriptor of the failing beat
   * - Two descriptors of one flow, the first with a payload read error
     - The first completes with dma_err before the second's records, and the second is scanned from the group states the flow had before the first
   * - Ring setup register written while RING_STATUS.idle is 0
     - Refused with SLVERR
