Microarchitecture
=================

The block is built around its banks. Each bank owns one slice of the address
space and holds the tags, data, fabric MSHRs and coherence trackers for it, so
two requests to one line always meet in one tag pipeline. Four core ports sit
in front of the banks, each with an SVB, a stream engine and a log writer. A
crossbar carries requests to the banks and response lanes back. One fabric
interface with a shared writeback buffer connects the banks to the mesh, and a
maintenance engine and the register block serve the whole cluster. The
behaviour seen at the ports is specified in *Interface*. This document
describes how the units produce it and the rules each unit must keep.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 30 10 38

   * - Unit
     - Module
     - Instances
     - Role
   * - Top level
     - ``pb_l2_top``
     - 1
     - Ports of the block, instances below
   * - Bank
     - ``pb_bank``
     - ``NUM_BANKS``
     - Wraps the units of one bank
   * - Bank arbiter
     - ``pb_bank_arb``
     - per bank
     - Input queues, priority, aging, issue conditions
   * - Tag pipeline
     - ``pb_tag_pipe``
     - per bank
     - Tag lookup, SECDED, RRIP, way masks, index pointer, presence vectors
   * - Data pipeline
     - ``pb_data_pipe``
     - per bank
     - Data RAM access every two cycles, SECDED correction, poison
   * - MSHRs
     - ``pb_mshr``
     - per bank
     - Eight fabric MSHRs, merge and promotion, fill buffers, victims
   * - Coherence engine
     - ``pb_coh``
     - per bank
     - Snoop trackers, back-invalidation, L1-D MESI, external snoops
   * - Bank lanes
     - ``pb_bank_lanes``
     - per bank
     - Response lane FIFOs toward each core, room reserved at issue
   * - Core port
     - ``pb_core_port``
     - ``NUM_CORES``
     - Pin channels of one core, credits, SVB lookup, ordered output queue
   * - Crossbar
     - ``pb_xbar``
     - 1
     - Requests, index updates and promotions to banks, lanes back to ports
   * - Streamed value buffer
     - ``pb_svb``
     - ``NUM_CORES``
     - 32 blocks, fully associative, true LRU, lookup on every fetch
   * - Stream engine
     - ``pb_stream_engine``
     - ``NUM_CORES``
     - Four streams, log reads, pointer check, rate matching, pause
   * - Log writer
     - ``pb_log_writer``
     - ``NUM_CORES``
     - Twelve-entry packing, log addressing and wrap, index update queue
   * - Fabric interface
     - ``pb_fabric_if``
     - 1
     - Fabric channels, routing by transaction ID, stray ID guard
   * - Writeback buffer
     - ``pb_wb_buffer``
     - 1
     - 32 lines waiting for the fabric, snoop answers from the buffer
   * - Maintenance engine
     - ``pb_maint``
     - 1
     - Tag initialization walk, set/way flush, log way resizing
   * - Registers
     - ``pb_regs``
     - 1
     - APB slave, configuration, counters, error log, interrupt

The larger units are split into modules of their own. The bank arbiter takes
its candidates from ``pb_bank_sources``, whose input queues are
``pb_bank_queue`` and ``pb_bank_req_queue`` instances with their heads held by
``pb_bank_park``. The L1-I victim notices wait in ``pb_bank_notice_queue``,
and each core's start queue and its order against the low queue are placed in
a ``pb_bank_low_order``. ``pb_bank_candidates`` builds the candidate op of
every queue head and offer and judges its lane room and data slot. The tag
pipeline keeps its RAM in ``pb_tag_ram``, chooses the victim in
``pb_tag_victim`` and places its decision in ``pb_tag_decide``, which takes
core requests and external snoops from ``pb_tag_core_op`` and
completions, fills and walker steps from ``pb_tag_complete``. The data
pipeline keeps each half of the line in a ``pb_data_ram``. ``pb_mshr`` holds eight ``pb_mshr_entry`` instances and
``pb_bank_lanes`` one ``pb_bank_lane`` per core and lane. The core port is
made of ``pb_port_fetch``, ``pb_port_data``, ``pb_port_snoop``,
``pb_port_credit`` and the ordered queue ``pb_port_iside_queue``, the crossbar
of ``pb_xbar_pick`` and ``pb_xbar_lane``, and the registers of
``pb_regs_map`` (generated from the register table), ``pb_regs_counters`` and
``pb_regs_errlog``. ``pb_bank_pkg``, ``pb_port_pkg`` and ``pb_fabric_pkg``
hold the types internal to the bank, the core port and the fabric interface.
The SVB keeps its data in ``pb_svb_data``, the stream engine runs four
``pb_stream`` instances with the log line check ``pb_stream_check``, the
share lookup ``pb_stream_lookup`` and the filter of recent fetch lines
``pb_stream_recent``, and ``pb_low_arb`` shares a core's low
channel between its log writer and its stream engine. ``pb_stream_pkg`` and
``pb_log_pkg`` hold their internal types.

The common cells are ``pb_fifo``, ``pb_rr_arb``, ``pb_lru``,
``pb_secded_enc``, ``pb_secded_dec`` and the reset register ``pb_reset_reg``,
and the RAM wrappers ``pb_ram_1p``
and ``pb_ram_1r1w``, which build arrays of up to 4,096 bits from flops and map
larger ones onto the platform's RAM macros. ``pb_pkg`` holds the parameters,
field types and the messages that cross a unit boundary.

Storage
-------

The address interleave and the placement of log lines are given in
*Interface*. Both builds come from the same parameters, and all widths
derive from ``NUM_BANKS`` and ``SETS_PER_BANK``.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Array
     - Full build
     - Reduced build
   * - Banks x sets x ways
     - 8 x 512 x 16
     - 2 x 256 x 16
   * - Data RAM per bank, one port
     - 2 x (8,192 x 292 bits)
     - 2 x (4,096 x 292 bits)
   * - Tag RAM per bank, one read and one write port
     - 512 x 1,136 bits
     - 256 x 1,184 bits
   * - SVB data per core, one read and one write port
     - 32 x 512 bits
     - 32 x 512 bits
   * - Writeback buffer, one read and one write port
     - 32 x 512 bits
     - 32 x 512 bits
   * - MSHRs
     - 64 (8 per bank)
     - 16 (8 per bank)
   * - Log lines at two log ways
     - 8,192 (98,304 entries)
     - 1,024 (12,288 entries)

The data row of a line is ``{set, way}`` (``DATA_ROW_W`` bits). Each line is
held as two 292-bit halves, one per beat, in two RAMs. A half is 256 data bits
and four 9-bit check codes, one per 64-bit granule (``GRANULE_ECC_W``). A half
is tiled on 2,048 x 39 macros, eight wide (312 bits) and four deep in the full
build or two deep in the reduced build, so a bank has 64 data macros in the
full build and 32 in the reduced one. The ninth check bit of each granule
takes 4 of the 24 bits that a 288-bit half left unused, so it costs no macro.
The SVB keeps the eight poison bits of each entry in flops beside its tag, and
the writeback buffer keeps them beside each line.

Granule code
~~~~~~~~~~~~

The granule code is a Hsiao SECDED code with one check bit more than 64 data
bits need. Every data column of its check matrix has weight 3, and each check
bit covers 21 or 22 data bits. ``pb_secded_matrix`` picks the columns when the
design is elaborated. The tag code comes from the same function with the least
check width for its entry.

A granule that is written poisoned is stored with its check bits XOR the poison
pattern ``0_1111_1111``, which has weight 8. The syndrome of each case then
falls into one class only:

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Granule as read
     - Syndrome weight
     - Decoded as
   * - Good
     - 0
     - Good
   * - Good, one flip
     - 1 or 3, a column
     - Corrected (``ERR_DATA_SINGLE``)
   * - Good, two flips
     - 2, 4 or 6
     - Uncorrectable (``ERR_DATA_DOUBLE``), returned as poison
   * - Poisoned
     - 8, the pattern
     - Stored poison, returned as poison and not reported
   * - Poisoned, one flip
     - 5, 7 or 9
     - Uncorrectable (``ERR_DATA_DOUBLE``), returned as poison

Note that a poisoned granule with one more flip is reported even though its
poison was already known, because the flip is a new array error. Three or more
flips are outside the code. ``pb_data_pipe`` checks at elaboration that its
granule code keeps these classes apart (``pb_secded_keeps_poison``).

The decoders work on the RAM output, beat 0 in the cycle after T3 and beat 1
in the cycle after that, as in the fetch paths below. A syndrome bit is the XOR
of at most 22 data bits and one check bit, fewer than the 26 data bits of the
least (eight-bit) code, so the extra check bit adds no cycle to a fetch.

Tag entry
~~~~~~~~~

A set row holds the 16 entries of the set and is read and written whole,
because the macros have no write mask. Each entry carries a SECDED code.

.. list-table::
   :header-rows: 1
   :widths: 26 12 12 50

   * - Field
     - Full
     - Reduced
     - Meaning
   * - Tag
     - 28
     - 31
     - Line address bits above the set
   * - Fabric state
     - 2
     - 2
     - I, S, E or M toward the fabric. I marks the entry invalid
   * - L1-D sharers
     - 4
     - 4
     - One bit per core
   * - L1-D owner flag
     - 1
     - 1
     - The single sharer holds the line in E or M
   * - L1-I presence
     - 4
     - 4
     - One bit per core, exact except after a dropped victim notice
   * - SVB presence
     - 4
     - 4
     - One bit per core, conservative
   * - Index pointer
     - 18
     - 18
     - ``pb_idx_ptr_t``
   * - RRIP value
     - 2
     - 2
     - Re-reference prediction, 0 near to 3 distant
   * - SECDED
     - 8
     - 8
     - Check bits over the 63 (66) bits above
   * - Total
     - 71
     - 74
     -

The L1-I and SVB bits are set when the bank returns a fetch or a prefetch to
that core and cleared only by an instruction-side invalidation or the loss of
the line. Because the SVB bit stays set after an SVB hit moves the block into
the L1-I, it also covers L1-I copies that arrived through the SVB. Tag entries
of a log way are kept invalid, so no lookup hits them.

Replacement
~~~~~~~~~~~

A miss chooses its victim by RRIP in T1, a stage ahead of the decision, and
again on the corrected row after a tag error. The eligible ways are
those allowed by the requesting core's way mask, minus the log ways, the
pending-log way, ways reserved by another MSHR in the set and ways whose line
has an active tracker. If the mask leaves no way, all non-log ways except the
pending one are used, and the miss reports nothing. An invalid eligible way
is taken first. Otherwise the lowest-numbered eligible way with the highest
RRIP value is taken, and the values of the eligible ways are raised by the
amount that brings the victim to 3. A fill is inserted at 2, and a hit by a
fetch, data request or prefetch sets the value to 0. If no way is eligible,
the request waits at the head of its queue.

The register block reports a mask that leaves no way as ``ERR_WAY_MASK``,
once each time the condition starts. Its check closes the same ways as the
fallback, the log ways and, while ``log_pending`` is set, the pending-log way.
A mask that names only the pending way and log ways is therefore reported when
``GROW_LOG`` raises ``log_pending``, and the end of the grow changes nothing.
A ``SHRINK_LOG`` or a mask write that opens a way ends the condition. The
check reads only the mask registers and the engine's ``log_ways`` and
``log_pending`` registers, and its result is registered before it reaches
``CFG_STATUS`` and the error log.

Pipelines
---------

Tag and data pipeline
~~~~~~~~~~~~~~~~~~~~~

The tag pipeline accepts one operation per cycle, and each operation is a
read-modify-write of its set row.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - A
     - Arbitration among requests whose lane room is reserved (and, for data
       operations, whose data slot is free), lane room reserved, chosen
       operation registered
   * - I
     - Issue register, which drives the tag RAM's read set and A1
   * - A1
     - Tag RAM read
   * - T1
     - Row out, pending-row bypass, SECDED check in parallel with the tag
       compare on the raw row, uncorrectable ways cleared, MSHR and tracker
       match of the line, ways allowed by the configuration
   * - T2
     - Decision: hit or miss, victim, new row, MSHR or tracker allocation
   * - T3
     - Row write, data command, lane entry, allocations and feedback
       applied in the MSHRs, trackers and queues

When the operation in T1 works on the same set as the one in T2, it is held
together with A1 and I, and A picks nothing while a stall holds the operation
in I, so back-to-back operations on one set cost a one-cycle bubble. While a
stall holds the operation in T1, the tag RAM reads the set of that operation
again, and the operation in A1 reads its own row in the cycle the stall ends,
so its row holds every write made during the hold. It is held one cycle more when
the operation on its set in T3
allocates, merges into or completes an MSHR or tracker. Log reads and writes
and the completion of a maintenance request read no tag row and are never
held. The stall is found a cycle ahead, from the operations that will be in
T1, T2 and T3 and the decision in T2, and registered, so the arbiter and the
tag RAM's address registers take it from a register. An operation in T1 whose set is
being written in T3, or was written in the cycle before, takes that row in
place of the RAM row, and this forwarding is the only bypass. Whether the T1
operation takes such a row is found a cycle ahead, from the set of the
operation that will be in T1 (the one held there during a stall) and the
decision in T2, and registered.

The MSHR and tracker match of the line is made in T1 against registered state
and registered for T2. A decision reaches the MSHRs, trackers and queues from
T3, and no operation on its set leaves T1 before a change of an MSHR or
tracker has been applied, so the match that T2 uses includes every allocation
made by the operations ahead. Two operations on one line therefore never both
allocate, and a prefetch behind a write sees the write's tracker. The free MSHR
that T2 takes is chosen a cycle ahead. The MSHRs register the two lowest
entries that are neither live nor being allocated in T3, and T2 takes the
first unless T3 allocates it in the same cycle, else the second. An MSHR
freed in a cycle is therefore offered one cycle later. T2 takes the free
trackers as they are in its own cycle, and a tracker being allocated in T3
counts as busy, so the operation in T2 retries if it needs that tracker. The
limits on prefetch and maintenance MSHRs are judged from the counts of the
cycle before, which include the allocation made in T3 in that cycle, plus the
allocation in T3 now. An MSHR freed in that cycle still counts for one more
cycle.

An operation that retries writes its row back as it was read. T3 registers
both the new row and the row as read, and selects between them with the
registered retry, so the retry, which depends on every resource the decision
checks, does not drive the row in T2.

The data RAMs start one line access every two cycles (the data slot), beat 0
half in the first cycle and beat 1 half in the second. An operation that needs
the data array issues only when its T3 falls on a slot start, which A ensures
by never placing two data operations next to each other in I and A1. A data
operation is not picked while I holds one, nor while I is empty and a stall
holds one in A1. Tag-only
operations (index updates, L1-I victim notices, coherence completions without
data, snoops that move no data, directory updates, walker steps) use the other
cycles.

A fetch sets its core's L1-I bit, and an index update with ``svb_hit`` set
sets the bit of its core on a tag hit as it rewrites the pointer. A victim
notice (``BOP_NOTICE``) clears the bit of its core on a tag hit and does
nothing on a miss. Neither waits behind a tracker, and a notice is ordered
against later operations on its set by the row forwarding of the pipeline. A
prefetch that hits a line with its core's L1-I bit set is answered with one
``LB_PREFETCH_SKIP`` beat carrying its ID and line, reads no data and leaves
the row as it was, unless it carries ``demand`` (promoted), in which case it is
served as before. The skip is decided ahead of the drop of a prefetch to a
line with an L1-D owner.

The decision of a demand fetch (``BOP_FETCH`` with ``demand`` set) that
answers with data and finds a valid pointer also writes an ``LB_POINTER``
beat (ID, line and pointer) into its core's prefetch lane, when that lane
shows ``SNOOP_ROOM_MIN`` = 4 free entries at the decision, and the data beats
then carry no valid pointer. The beat takes no reservation, like a snoop
header, and is written in T3. With less room the data beats carry the pointer
as before. A fetch completed by a coherence completion after a downgrade
returns its pointer with the data. In ``tc_pointer_early_bank`` (``make test
TESTS=tc_pointer_early_bank``) the pointer beat leaves the lane 7 cycles after
the fetch entered its queue, one cycle ahead of beat 0 of the data.

The victim of a miss is chosen in T1 on the raw row. When T1 finds a tag
error, the pipeline stalls for one cycle, in which T2 compares the tag and
chooses the victim again on the corrected row. T2 then decides on that row and
T3 writes it back. The operation is not replayed through arbitration. If the
next read of that row after the rewrite shows a correctable error again, it is
reported as ``ERR_TAG_HARD``.

T1 chooses two victims side by side, one among the ways of the core's mask and
one among the ways of the fallback, and takes the second only when the core's
mask leaves no way. The way masks and log ways reach the bank late in the
cycle, so the empty mask selects after the choice, which gives the same victim
as a choice among the selected ways. T1 also decodes the operation that enters
T2 into one flag per operation, plus the tagless, core request and read flags,
and T2 registers them beside the operation, so the decision starts from those
flags rather than from the operation code.

An uncorrectable way is cleared in T1, on its way into the T2 row register. It
becomes invalid with a distant re-reference value, and its bit is taken out of
the hit mask. T2 therefore decides on registers alone, and the mask of
uncorrectable ways reaches only the error record, the event outputs and the
status of a walker flush. This moves no cycle at the bank's ports.

Fetch paths
~~~~~~~~~~~

Cycle 0 is the cycle in which the request is valid at the core pins.

.. list-table:: L2 hit
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - 1
     - SVB lookup
   * - 2
     - Crossbar into the bank fetch queue
   * - 3
     - A
   * - 4
     - I
   * - 5
     - A1
   * - 6
     - T1
   * - 7
     - T2
   * - 8
     - T3, data RAM beat-0 half read
   * - 9
     - Beat-1 half read, beat-0 correction
   * - 10
     - Beat 0 into the fetch lane
   * - 11
     - Response crossbar register, beat 0 on the pins through the bypass of the
       empty ordered output queue, beat 1 follows in cycle 12

The bank's part, from the fetch queue to beat 0 on the lane, takes 8 cycles
(``tc_bank_hit_latency``), and a data-slot misalignment can add one cycle in A.
An unloaded hit measured at the core pins (``tc_unloaded_latency``) takes 11
cycles against the target of 14. The issue register I added the eleventh
cycle, to take the arbiter's decision off the tag RAM address.

.. list-table:: SVB hit
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - 1
     - SVB lookup
   * - 2
     - SVB RAM read
   * - 3
     - Ordered output queue and output register
   * - 4
     - Beat 0 on the pins, beat 1 follows in cycle 5

Data requests skip the SVB lookup and follow the bank path.

Bank queues and arbitration
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 36 14 50

   * - Queue
     - Depth
     - Notes
   * - Fetch, per core (``FETCH_QUEUE_DEPTH``)
     - 4
     - Demand class
   * - Data, per core (``DATA_QUEUE_DEPTH``)
     - 4
     - Demand class, WriteBack line held beside it
   * - Low, per core (``LOW_QUEUE_DEPTH``)
     - 4
     - Prefetches, log reads and log writes in arrival order
   * - Stream start, per core (``LOW_QUEUE_DEPTH``)
     - 4
     - Prefetches and log reads marked ``stream_start``
   * - Index update (``INDEX_QUEUE_DEPTH``)
     - 4
     - Drops new updates when full
   * - L1-I victim notices, per core (``NOTICE_DEPTH``)
     - 4
     - Drops new notices when full, cancelled by the core naming the line again
   * - Walker (``WALK_QUEUE_DEPTH``)
     - 2
     - Maintenance engine operations
   * - External snoop
     - 2
     - From the fabric interface
   * - Lane, per core and lane (``LANE_DEPTH``)
     - 8 beats
     - Fetch, prefetch and data lanes

Fills, replays of merged requests and coherence completions come from the
MSHRs and trackers and have no queue. The MSHRs offer one request at a time
from a register, demand MSHRs first. While an offer waits, the next one is
picked among the other MSHRs, so a take loads it at once, and the taken MSHR
marks its request in flight in the next cycle.

The fetch, data, low, stream start and index queues load their input into the
entry at the write pointer in every cycle in which that entry is free, with or
without a push. A push then only moves the write pointer and marks the entry
live, so the input valid, which arrives late in the cycle, enables no request
or line register. The contents of a free entry are never used.

Priority
~~~~~~~~

A picks one operation per cycle from six classes, highest first. Each class
is a round robin, and the demand class has two tiers with a pointer each.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class
     - Members
   * - Urgent
     - A low queue whose offered head is a promoted prefetch, external
       snoops, fills and replays that answer a core (they reserve lane
       room), coherence completions that answer a core once they have waited
       ``ANSWER_AGE_LIMIT`` = 8 cycles, and an offer that answers no core once
       it has waited ``SILENT_AGE_LIMIT`` = 16 cycles
   * - Demand, first tier
     - The fetch queues, a data queue whose head has waited
       ``DATA_AGE_LIMIT`` = 32 cycles, a low queue whose head has waited
       ``AGING_LIMIT`` = 64 cycles or that holds a promoted prefetch behind
       its head, and the walker queue once its head has waited
       ``AGING_LIMIT`` cycles
   * - Demand, second tier
     - The data queues whose heads have not yet aged, and the coherence
       completions that answer a core before they age
   * - No answer
     - Fills and coherence completions that answer no core (they reserve no
       lane room), before they age
   * - Low
     - Low queues and the walker queue
   * - Idle
     - Index updates and L1-I victim notices, round robin between the two

A demand fetch therefore goes ahead of a demand data request and of a
coherence completion that has waited less than 8 cycles, and a data head that
has waited 32 cycles competes with the fetches as an equal, so data is delayed
by at most the first tier's round robin beyond that. A completion that answers
a core waits behind the fetches, and shares a round robin with the young data
heads, for at most 8 cycles, and then takes its turn in the urgent round
robin. A write or a downgraded read therefore pays at most that bound plus one
urgent round for the fetch hits it lets pass. Fills and replays stay in the
urgent class, because the MSHRs offer from one register and a fill held there
behind the fetches would hold every demand fill behind it (RV-4). An aged low head
stays in the first tier until it is served, so it is passed over at most
twelve times by other demand picks and issues within ``AGING_LIMIT`` plus the
pipeline depth. An offer that answers no core waits below demand, and after 16
cycles it goes back among the urgent operations, so no MSHR or tracker
starves, and the MSHR offer behind it is delayed by at most that bound.

A promotion (``pb_promote_t``) for a prefetch still in a low queue marks it,
and the queue joins the first tier until that prefetch issues. While the
promoted prefetch is the offered head, it is in the urgent class. A core has
already looked up that line and waits for it in the SVB, and its wait began
before the promotion reached the bank, so the prefetch is served ahead of the
fetches. The older entries ahead of it stay in the first tier, which keeps the
urgent class to one op for each claimed SVB entry. For a prefetch
already in an MSHR, the MSHR is promoted instead. A prefetch pushed with
``demand`` set, or marked by a promotion, issues with ``demand`` set, and the
tag decision never answers it with a skip.

Each core's low class has two queues. Entries marked ``stream_start`` (a new
stream's first log read and first prefetches) go to the start queue and the
rest to the low queue, and the core's low channel is ready only while both
have room. The start queue's head is offered in place of the low queue's head
unless the low queue's oldest entry has waited ``STREAM_PASS_LIMIT`` = 64
cycles since it arrived (each entry has a saturating arrival counter), so a
new stream's traffic passes younger entries but never one that has waited the
bound. The two queues of a core have at most one operation in the pipeline
between them, and the decision returns to the one in flight. Each queue keeps
its own head age, and the offered head's age decides whether the core's low
source joins the first demand tier, so the aging rule is unchanged.

Each core's start queue is placed in a ``pb_bank_low_order`` beside its low
queue. The block chooses the offered head, routes the pick and its outcome to
the queue that holds the operation, and finds the offered head's lane room and
slot need from the entries of both queues.

L1-I victim notices come from three places: the victim of a fetch
(``victim_valid`` of an ``RQ_FETCH``), an ``RQ_NOTICE`` transfer on the fetch
channel, which never enters the fetch queue, and the victim of a promotion.
Each core has four notice slots, and one core can add two notices in a cycle
(its fetch channel and a promotion). A fetch or promotion of line X, or a new
notice of X, from core c cancels a waiting notice of X from c. A notice that
finds no free slot of its core is dropped. The idle class offers the lowest
waiting slot of the cores in round robin, and the slot leaves at the pick,
because a notice never waits for a line or retries. A picked slot takes a new
notice from the next cycle on, which keeps the pick off the slot writes. The
queue registers the transfers of the fetch channels and the promotions before
it compares them with its slots. A fetch can be picked no earlier than the
cycle after it arrives, which is the cycle its cancel acts, so a notice of its
line is either cancelled or picked ahead of it, and the fetch then sets the
bit after the clear. The drops of one cycle can exceed one, so they are added
to a backlog that reports one ``notice_drop`` per cycle.

A notice never takes an issue slot, a data slot, lane room or a line from a
ready fetch. The idle class picks it only in a cycle in which no fetch is
ready, it reserves no beats, and it neither retries nor holds a line. It does
read and rewrite its set row, so a fetch of the same set picked right after it
is held in T1 for one cycle, as behind any operation on its set, and such a
hold stops A for that cycle.

A low or walker operation that needs the data slot is not picked while a fetch
queue offers a head that is held back only by its lane room or by a data
request of its line, so the slot stays free for the fetch. The low operation
loses nothing beyond its aging bound, because an aged head is in the demand
class.

An aged walker step that needs no data slot (an init or a way clear) is not
picked while a low head of the first tier has lane room and waits only for the
slot. Otherwise the step could win the round while the slot is busy, and the
pointer would move past the low head, which would then wait out another round.

An operation issues only if room is reserved in the lane FIFO that it will
write and, for a data operation, only into a data slot. The room is reserved
when A picks the operation, and the lanes take the reservation a cycle later.
The room that the arbiter and the snoop check see already counts a
reservation on its way.

To keep the pick within the cycle, the bank keeps a copy of the reservation
on its way decoded by lane, so that each lane's room is found from registers
of that lane alone. The arbiter notes for every lane whether it has room for
one and for two beats, and finds the lane and beats that each entry of a queue
needs, not only its head, from the entries, which are registers. The queue's
offer, a one-hot register of the offered entry, then selects the head's need,
and the room check is the last step before the class grants. The grants,
each gated by the classes above it, select the picked operation directly. The
stall that holds the issued operation gates only the pick, the takes of the
MSHR and coherence offers and the queue issues, which keeps these apart from
the wide operation select. The pick is the same in every cycle as with a check
of the head alone, and assertions compare the two. A queue selects its head's
line by a second one-hot copy of its read pointer.

Queue heads
~~~~~~~~~~~

A head stays in its queue from issue until the decision reaches it from T3. A
request whose line is busy (an MSHR or tracker holds it as read line or victim
line, including a writeback not yet completed, or an MSHR of the line still
owes its CompAck) either joins the MSHR, for a read with fewer than four
waiters, or goes back to wait at the head of its queue until the line is
released or 16 cycles pass. A waiting head holds only the queue it heads.

The data, low, index, walker and snoop queues have at most one operation in
the pipeline, so one of them issues at most once every six cycles, and other
queues fill the cycles between.

A fetch queue offers two heads. While its first entry is in the pipeline, the
second entry is offered too, unless it is for the same line. The offer comes
from a register and is made only after a cycle in which the queue saw no issue
and no decision. The one-hot register of the offered entry is loaded together
with it, so the offer reaches the room check without a select. After the
first entry issues this costs nothing, because the first entry holds the data
slot in the next cycle. The pipeline
decides in issue order, so a queue's decisions still come back oldest first,
and the first decision to return belongs to the first entry. When the first
entry is sent back to wait and the second is then decided, the second is
answered first. This is the only case in which a fetch is decided ahead of an
older fetch of its queue. It needs two lines, and the fetch channel answers
fetches in any order. A second entry that is sent back is not offered again
until the first entry leaves or the line is released, and the first entry is
not offered again while the second is in the pipeline. A second entry decided
while the first waits leaves the queue together with the first.

A fetch is never picked while its own core's data queue holds a request for
the same line, so a fetch never overtakes a data request of its line. The data
request issues in its own tier, and the fetch follows it. Every fetch entry is
compared with the data entries a cycle ahead, so the fetch also waits one
cycle after the last such data request leaves its queue.

Measured load
~~~~~~~~~~~~~

These figures come from ``tc_loaded_latency`` with seed 1 on commit
``4581ab9``, run by ``make test TESTS=tc_loaded_latency`` in the second
simulator, with data traffic through the whole 25000-cycle window. Each bank
uses 63 to 79 % of its data slots. Per 100 cycles it issues 8 to 15 demand
fetches, about 15.5 demand data requests, about 7.3 completions (0.5 to 0.6 of
them answer no core), 1.1 to 1.5 fills, up to 2.5 prefetches, 0.6 log reads
and writes, up to 6.6 index updates and 7.5 to 15 victim notices.

The 99th percentile of the demand fetch hits is 19 cycles and the 99.9th
percentile 23 cycles, and Verilator gives 19 and 26 cycles on the same
commit. With fetches behind every fill and completion that
answers a core, and promoted prefetches in the first tier, the same test gave
21 and 30 cycles on commit ``b85ae1d``. The 25 hits at or above the 99th
percentile that went through a bank spent a mean of 2.1 cycles in the
crossbar, 6.2 in the bank fetch queue, 5.4 from A to T3 and 5.6 in the data
read, the lane and the port. The queue time runs to the pick in A.

The other 19 hits at that percentile never entered a bank fetch queue (mean
22.5 cycles). They claimed a pending SVB entry whose prefetch had only just
reached its bank, so they wait for the promoted prefetch. Such a hit reaches
the core pins 13 cycles after the prefetch is picked in A, and the promotion
reaches the bank 3 cycles after the fetch's request. A promoted prefetch that
waited in the first tier lost the data slot to the urgent operations and to
the fetches of the round robin, which put 38 such hits at 20 cycles or more.
In the urgent class it waits only for the data slot and the few other urgent
operations.

.. list-table:: Mean queue wait of the bank hits at or above the 99th percentile
   :header-rows: 1
   :widths: 60 20 20

   * - Cause
     - Cycles
     - Before
   * - Data slot taken by the op in I (another fetch 0.9, demand data 0.5,
       urgent 0.5, prefetch or log 0.1)
     - 2.0
     - 4.3
   * - Lost to another core's fetch
     - 0.7
     - 1.7
   * - Behind its own queue's head while that head is in the pipeline
     - 0.6
     - 0.5
   * - Lost to an urgent op that answers a core
     - 0.5
     - 1.9
   * - Behind its own queue's head while that head waits
     - 0.4
     - 1.9
   * - Lost to a demand data request
     - 0.4
     - 0.3
   * - The head itself waiting for its busy line
     - 0.4
     - 0.5
   * - Set hold in T1
     - 0.1
     - 0.5

The columns are means over different sets of hits, those at or above 19
cycles now and those at or above 21 cycles before. The test also recomputes
the percentile with the waits that a change would remove taken out of every
hit. This is a bound, because the work that a change pushes back is not
charged to anyone. Removing the waits behind a head in the pipeline, or
either of the waits lost to another fetch, gives 18 cycles, and every other
single cause leaves 19.

Flow control and deadlock avoidance
-----------------------------------

These reservations keep each dependency pointed toward something that
finishes without help:

* Responses toward a core are never stalled. The core port takes one beat per
  cycle from each lane class, and a bank issues only with lane room reserved,
  so a decided operation always has a place for its result.
* Each bank has ``MSHRS_PER_BANK`` = 8 MSHRs. At most ``MSHR_PREFETCH_MAX``
  = 4 hold prefetches and at most ``MSHR_MAINT_MAX`` = 2 hold maintenance
  work, so demand (Cbo operations included) always has two entries it can
  reach. A prefetch miss that finds four prefetch MSHRs live is dropped rather
  than left to block its low queue.
* Each bank has ``CORE_TRACKERS`` = 4 trackers for core-side operations and one
  more, ``EXT_TRACKER``, reserved for external snoops. An external snoop never
  waits for an MSHR. It can wait for an active tracker on the same line, which
  depends only on core answers.
* Cores answer snoops and return snoop credits without waiting for their
  requests, and the block takes snoop answers without backpressure.
* Read data and completions are always accepted by the banks. Each MSHR has a
  two-beat fill buffer, and a completion only frees state. The fabric
  interface stops taking read data only while a stray CompAck is owed and
  has no room to wait (see MSHRs), and the home takes CompAcks without
  waiting for the block.
* Writeback buffer entries are freed by completions, which the home gives
  without waiting for the block.
* Log lines are pinned, so log reads and writes need no MSHR and no tracker.
  Retire reports and index updates are dropped when their queues are full, so
  streaming cannot hold up a core.

MSHRs
-----

Each MSHR carries one fabric read, one writeback, or a read with the writeback
of its victim. Its transaction IDs are ``{bank, MSHR, 0}`` for the read or
maintenance request and ``{bank, MSHR, 1}`` for the writeback or evict.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Kind
     - Use
   * - Demand
     - Fetch, ReadShared, ReadUnique or Upgrade miss. Any free entry
   * - Prefetch
     - Stream prefetch miss with memory fills enabled. At most four live
   * - Maintenance
     - Writeback of a line flushed by the walker. At most two live
   * - CMO
     - Cbo operation. Holds the line from its local step until the fabric
       completes the maintenance request, and owns the WriteClean or
       WriteBack that precedes it

An MSHR holds the line address, the set and the way reserved for the fill, the
victim's line address and whether it is modified, the fabric state granted,
the fill buffer, and up to four waiters. The first requester and the waiters
are answered in order when the fill is written, and the waiters replay
through the MSHR offer. An offer that answers a core is urgent (see
*Priority*), and the offer register holds it until it is taken. A fill that
answers no core waits below demand for up to 16 cycles. A read to a line with an MSHR in flight joins its waiter
list. A demand request that joins a prefetch MSHR, or a promotion that names
it, makes it a demand MSHR. If its request has not been sent, it goes out with
``prefetch`` clear, and its demand waiters replay first.

The victim is chosen at once. While the read is outstanding, a tracker
back-invalidates the victim's L1 and SVB copies, and a modified victim is
pushed into the writeback buffer (``pb_wb_push_t``). A clean victim is pushed
as an Evict. The MSHR owns that writeback until the fabric completes it, and
its line match covers the victim line until then. A request to the victim line
therefore waits instead of reading stale memory. The fill writes the tag and
data arrays once the victim has left, answers the first requester from the
fill buffer, and asks the fabric interface to send CompAck. The MSHR holds
the line until the fabric interface reports that the CompAck has left on the
fabric pins.

A read data beat with poison is reported as ``ERR_POISON_FILL`` only if no beat
of the same fill already in the fill buffer carries poison, so a line poisoned
in both beats is reported once. Read data that matches no live read is
reported as ``ERR_FABRIC_ID`` and never as a poisoned fill. The read data and
the completion of one cycle are reported side by side, so the MSHRs can make
two reports in a cycle, and a completion for no live transaction never hides
the poisoned fill or the stray read data that comes with it.

Beat 1 of stray read data still owes a CompAck, which waits in a three-entry
queue behind the CompAcks of the MSHRs. The queue never drops one. Instead
the bank raises ``o_stray_hold``, a registered level, once two entries are in
use after the cycle's push, and the fabric interface keeps
``o_fab_din_ready`` low while any bank's level is high. A beat taken at the
pins reaches the bank one cycle later, from the fabric interface's input
register, and the level closes the pins one cycle after the push it counts.
One more beat can therefore arrive after the level is decided, so the level
rises one entry short of full. The third entry lets a lone stray pass without
stalling the read data. The level falls once the queue has passed its
CompAcks on toward the pins, which needs the fabric to take CompAcks, and
the home takes them without waiting for the block. The assertion
``a_stray_room`` checks that no stray push meets a full queue. Stray read
data whose ID names no bank is handled in the fabric interface, which holds
``o_fab_din_ready`` low while its single CompAck register is occupied.

A CMO entry first runs its local step through a tracker (snoops to the L1-Ds
and instruction side as the operation requires). It then pushes a WriteClean
(CboClean) or WriteBack (CboFlush) if modified data was found, waits for its
completion, sends the maintenance request and waits for that completion before
the core is answered. A CboInval of a line present in the cluster drops any
modified data, from the array or from the owner's answer, and pushes an Evict
in place of the WriteBack. Core requests to the line wait throughout, and
external snoops are answered from the present state.

A maintenance entry owns the WriteBack or Evict of one flushed line until the
fabric completes it. Each bank shows the write-backs that a flushing command
waits for to the maintenance engine as one registered level,
``o_walk_wb_live``. It is high from the cycle after a maintenance entry is
allocated until the cycle after the completion that frees it. A walker answer
leaves T3 in the cycle of the allocation when the line has no L1 or SVB copy,
and with the tracker's push after it otherwise, so the level is high in the
cycle after every answer that sent a line. The assertions
``a_walk_answer_shown`` in ``pb_bank`` and ``a_walk_wb_shown`` in ``pb_mshr``
check this.

The level also covers the write-backs of the other entries (the victim of a
demand or prefetch miss, and the WriteClean or WriteBack of a Cbo operation)
that are live while the engine collects them. An entry's write-back is live
from its allocation until the fabric's completion. While ``i_wb_collect`` is
high, every entry with a live write-back joins a vector of tracked
write-backs, and it leaves the vector when its write-back ends. The level is
the registered OR of the maintenance entries and the tracked vector, so a
tracked write-back shows from the second cycle after it joins until the second
cycle after its completion. No entry joins while ``i_wb_collect`` is low, so
new victims cannot hold the level up once the engine has stopped collecting.
The bank takes ``i_wb_collect`` from the engine's register without a register
of its own, because it feeds only the AND-OR in front of the tracked vector.
The assertions ``a_tracked_shown``, ``a_tracked_joins_in_collect`` and
``a_tracked_live`` in ``pb_mshr`` check the vector.

An MSHR that is allocated for a line while another MSHR of that line still
owes its CompAck holds its fabric request until that CompAck has left on the
fabric pins, and victims and walker flushes stay off that way until then.
This keeps one fabric transaction per line at the home.

A waiter that misses again on the fill, such as a ReadUnique that finds the
line shared, allocates a second MSHR of the line. Replays pass an MSHR of
their line whose fill has been written, so both MSHRs drain their waiters.
New requests wait for both.

With memory fills disabled, a prefetch that misses is answered with a drop and
allocates nothing. A prefetch that finds an L1-D owner is dropped, and a
prefetch whose line has an MSHR waits behind it like any request.

Coherence engine
----------------

The tags are the directory. A tracker holds one operation while it sends
snoops to the cores, collects their answers and any modified data, and then
completes the operation through the tag pipeline. A completion that answers
a core waits behind the fetches for up to ``ANSWER_AGE_LIMIT`` = 8 cycles
(see *Priority*). Trackers serve
writes (ReadUnique and Upgrade with other copies), downgrades (a fetch or
ReadShared that meets an L1-D owner), victim back-invalidations, the local
step of Cbo operations, walker flushes and, in the reserved tracker, external
snoops.

A tracker counts the answers it expects per core. An operation can send one
core both an InvalidateI (on the fetch lane) and an L1-D snoop (on the data
lane) with the same tag, and only the L1-D answer may carry data. Snoops enter
a lane in T3 order, after the data of all earlier operations to that core, so
a snoop never overtakes data that its bank sent earlier.

An external snoop that misses in the tags while an MSHR still owns a writeback
of the line is answered with ``SNRSP_WB_BUF`` and the entry's ``wb_txn``. For a
SnoopUnique it also sets ``cancel_wb``, and the writeback buffer turns a
WriteBack that it has not yet sent into an Evict. A WriteBack already sent is
left to the home rule. The data pipeline holds such an answer until every
writeback push queued before it has been taken by the writeback buffer, so
the buffer always holds the entry that the answer names. A snoop that hits
in the tags is answered from the tags, also while a WriteClean of the line is
outstanding, and then carries the data from the array because memory does
not hold it yet.

Core port and crossbar
----------------------

Each core port has an eight-entry input buffer per credited channel, sized by
``FETCH_CREDITS`` and ``DATA_CREDITS``, and returns a credit when an entry
leaves. Fetches are looked up in the SVB in the cycle after they arrive. The
crossbar routes core requests by ``pb_addr_bank``, log operations by
``pb_log_bank`` and index updates by the bank of the logged line.

A fetch names its L1-I victim, and the port asserts that the victim is in the
bank of the fetched line. The SVB verdict decides what the fetch sends toward
its bank:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Verdict
     - Transfer
   * - Miss
     - ``RQ_FETCH`` on the fetch channel, with ``victim_valid`` and ``victim``
   * - Hit
     - ``RQ_NOTICE`` on the fetch channel when the fetch has a victim, with
       ``addr`` set to the victim line, otherwise nothing
   * - Claim
     - A promotion (``pb_promote_t``) with the victim. A later retry of the
       fetch goes out as ``RQ_FETCH`` with no victim, because the promotion
       has already named it, and a second notice could clear the bit of a
       line that the core has fetched again since.

A lookup starts only when the fetch channel's output register is free or
being emptied, and a claim also needs room in the two-entry promotion buffer,
so the verdict never finds its transfer without a place. Each fetch makes at
most one fetch-channel transfer, and the bank fetch queue's ready holds the
output register, so nothing is dropped in the port and the fetch credits bound
what waits. The crossbar steers the fetch channel without a queue of its own,
routing ``RQ_NOTICE`` by its ``addr`` like a fetch. Promotions pass through
its registered per-bank pick, which the banks take without backpressure.

The promotion channel has no order against the fetch channel, and the bank
sees a promotion a cycle after the crossbar takes it. A lookup or an SVB retry
of a line that a promotion still in the port's buffer names as its victim
therefore waits until that promotion has left. Otherwise the fetch of the line
could reach the bank first, miss the notice it must cancel, and leave the
notice to clear the L1-I bit of a line that the core holds again.
``tc_port_promote_order`` checks this order with the promotions held back.

The three lanes of each bank toward a core are drained by the port as follows:

* Fetch lane (``LB_FETCH_DATA``, ``LB_INVALIDATE_I``): into the ordered output
  queue, together with SVB-hit data. An InvalidateI kills any matching SVB
  entry as it enters the queue and leaves on the snoop pins in queue order.
  The queue holds four entries.
* Prefetch lane (``LB_PREFETCH_DATA``, ``LB_PREFETCH_DROP``,
  ``LB_PREFETCH_SKIP``, ``LB_LOG_DATA``, ``LB_LOG_ACK``, ``LB_POINTER``):
  into the SVB, the stream engine and the log writer. A skip and a pointer
  are single beats. It
  needs no order against invalidations, because an invalidation that reaches
  a pending entry first leaves it killed and its late data is dropped.
* Data lane (``LB_DATA``, ``LB_ACK``, ``LB_SNOOP_SHARED``,
  ``LB_SNOOP_INV_D``): onto the data response pins and the snoop pins, in lane
  order.

When an InvalidateI and an L1-D snoop are ready for the snoop pins in the same
cycle, one of them waits, and a snoop waits for a snoop credit. Snoop answers
are gathered into whole lines (``pb_bank_snoop_rsp_t``) and sent to the bank
named in the snoop tag, which is ``{bank, tracker}``.

The core port places SVB lines in the ordered output queue, and the SVB must
keep these rules toward it:

* A kill from the port takes effect before a lookup in the same cycle, so a
  fetch looked up in the cycle that an InvalidateI enters the queue misses
  the killed entry. A line reserved in that cycle would leave after the
  InvalidateI and leave a stale copy in the L1-I.
* At most one SVB line is reserved per cycle, either by a hit in the lookup
  or by the data of a claimed entry. The port offers the claimed-entry path
  only in cycles without a lookup.
* The two beats of a reserved line are written in consecutive cycles, beat 0
  first, and lines are filled in the order they were reserved.

Lookup timing
~~~~~~~~~~~~~

The SVB lookup passes from the core port through the SVB and back into the
port, the SVB's data store and the stream engine in one cycle, without a
register. Only the synthesis of the whole top times that path, so the port
keeps everything the lookup starts from in registers:

* The oldest fetch waits in a candidate register of its own, which drives the
  lookup address, the stream engine's copy of it and the victim guard. The
  register is loaded from the input buffer, the input register or the pins,
  whichever holds the oldest fetch, so a fetch is still looked up in the cycle
  after it arrives. A fetch enters the buffer's next free slot whenever the
  input register holds it, and the late push only moves the write pointer.
* The ordered queue registers what its head will present next (a fetch beat
  or an InvalidateI), and selects the head's contents by a one-hot copy of the
  head pointer. The room for an SVB line and the lane ready then depend only
  on registers and the lane beat. The next head state leaves out the cycle's
  SVB reservation, which cannot change it: a line is reserved only with room,
  so its entries reach the head only when the queue holds nothing else, and
  they are not filled yet.
* A lane beat that finds the queue empty, or the second beat of an open line,
  bypasses to the pins without the room check, because such a beat is always
  taken.
* The victim guard keeps its own copies of the victims of the last two
  promotions pushed, and uses the older one only while the promotion buffer is
  full, when it is the buffer's head. The guard then does not wait for the
  buffer's read select.

Assertions compare the candidate, the one-hot head, the head state and the
guard's copies with the values they stand for.


Streamed value buffer
---------------------

Each SVB entry holds a line address, its stream number and generation, the
eight poison bits and a state. A fetch looks up all entries that are valid,
pending or claimed. Replacement is true LRU over entries that are invalid or
valid, an invalid entry first. Pending, claimed and killed entries are never
chosen.

.. list-table::
   :header-rows: 1
   :widths: 14 40 14 32

   * - From
     - Event
     - To
     - Ending counted
   * - Invalid
     - Stream issues a prefetch into the entry
     - Pending
     -
   * - Valid
     - LRU replacement for a new prefetch
     - Pending
     - Discarded (old block)
   * - Pending
     - Prefetch data arrives
     - Valid
     -
   * - Pending
     - Drop arrives
     - Invalid
     - Dropped
   * - Pending
     - Skip arrives (``LB_PREFETCH_SKIP``)
     - Invalid
     - Skipped
   * - Pending
     - Fetch hits, promotion sent to the bank
     - Claimed
     -
   * - Pending
     - InvalidateI passes
     - Killed
     - Invalidated
   * - Claimed
     - Data arrives and is sent to the core
     - Invalid
     - Consumed
   * - Claimed
     - Drop or skip arrives, fetch sent to the bank as demand
     - Invalid
     - Dropped
   * - Claimed
     - InvalidateI passes, fetch sent to the bank as demand
     - Killed
     - Invalidated
   * - Killed
     - Data, drop or skip arrives and is discarded
     - Invalid
     -
   * - Valid
     - Fetch hits
     - Invalid
     - Consumed
   * - Valid
     - InvalidateI passes
     - Invalid
     - Invalidated

A block therefore ends once, as consumed, discarded, invalidated, dropped or
skipped. A skip of an entry that was claimed in the same cycle is a drop too,
and a skip of a killed entry reports nothing, because the kill was its ending.
A prefetch that the bank drops or skips never becomes a streamed block, and
the SVB counts no event for a skip (the bank counts it). A fetch resent to the
bank after a kill, a drop or a skip carries no victim, because the promotion
of its claim named the victim already.

The lookup and kill valids arrive late, since the port derives them from its
queue's room and the fetch lane. The SVB therefore matches every entry against
both addresses without them and applies the valids last. An entry that matches
the lookup holds the lookup's line, so a kill takes the lookup's entry exactly
when the kill address equals the lookup address, and one compare of the two
addresses stands for the kill's share of the verdict. The stream and generation
of the hit entry and of the offered claimed entry are both read ahead, and the
hit picks between them. A claimed line is offered unless the kill names the
line of the offered entry, which is selected from registers before the kill
arrives, so the kill passes one compare on its way to ``o_deliver_valid``. An
assertion checks these verdicts against the entry-by-entry forms.

Claimed entries whose data has arrived are offered round robin, from the first
one at or above a pointer, else from the lowest, and a delivery moves the
pointer just past the delivered entry. Every filled entry is claimed, so the
filled bits alone form the request and the search runs from registers. Whether
a filled entry lies at or above the pointer is kept in a register of its own,
written from the entry states before the cycle's delivery, because a delivered
entry always lies below the pointer that it leaves. The entry states take the
delivery from the offered entry's own kill match rather than from
``o_deliver_valid``, and apply it after every other event of the cycle, so the
port's ready passes a single gate into each entry. Assertions compare the
offer, the pointer and the registered bit with the round robin that they
stand for.

Whether any entry is invalid is kept in a register, which chooses between the
invalid and the free entries as the LRU's eligible mask. The replacement choice
therefore starts from registers, without a reduction of all 32 entry states in
front of it. The register is written from the next entry states without the
allocation, which always leaves its entry pending, and the allocation selects
last between the reductions with and without the victim. An assertion compares
the register with the entry states.

Stream engine
-------------

Each core has ``STREAMS`` = 4 streams. A stream holds its log pointer, the
bounds of the share it follows, the expected lap bit, a 16-entry address FIFO,
its count of blocks ahead and a ``STREAM_GEN_W``-bit generation number.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Behaviour
   * - Idle
     - Nothing to do. The state after reset
   * - Check
     - The log line at the pointer is read if the share lookup finds it
       readable. The stream goes on only if the entry at the slot equals the
       miss address and ``log_bad`` is clear. The line's lap bit becomes the
       expected lap
   * - Streaming
     - Issues the FIFO head while fewer than ``BLOCKS_AHEAD`` = 4 blocks are
       issued and not yet ended. Reads the next log line of the share once
       four or fewer entries remain, wrapping at the end of the share and
       toggling the expected lap
   * - Paused
     - The last issued entry had a clear hit bit. Returns to streaming when
       that block is consumed or the bank skips it. A skipped entry with a
       clear hit bit pauses the stream too, until the core looks its line up
   * - Waiting
     - The FIFO is empty and the next log line has not arrived
   * - Ended
     - A check failed, or the share has no further readable line and the
       entries held have issued. Issues nothing until the stream is replaced

When streaming is enabled for the core, a demand fetch that missed the SVB and
returned a valid pointer replaces a stream. A paused, ended or idle stream is
replaced first, the least recently active of them, and a streaming one (check,
streaming or waiting) only when none is quiet, again the least recently
active. The new
stream finds the share that holds the pointer's line, and ends at once if
there is none or if the line is not yet readable. Shares must not overlap. If
they do, the share of the lowest-numbered core that holds the line is used,
also when that share no longer fits the log ways, and the line is then not
readable. Each log line after the
first must have ``log_bad`` clear, the share's core number and the expected
lap bit, or the stream ends. An entry whose line is already in the SVB in any
state but killed, or among the core's recent fetch lines, is skipped without
being issued. The stream does not pause on a skipped line among the recent
fetch lines. A skipped entry with a clear hit bit whose line is held only in
the SVB (another stream's block, say) pauses the stream, which resumes at the
core's next lookup of that line. A lookup in the cycle of the probe counts as
recent, because the filter takes it only at the end of that cycle. The recent
fetch lines are
the last ``RECENT_FETCHES`` = 16 lines that the port looked up in the SVB,
demand and next-line fetches alike, kept in ``pb_stream_recent`` and compared
with the probed line in the same cycle as the SVB probe. They catch a line
that the core fetched while the stream was starting, which the L1-I would
otherwise hold when its block arrives. The L1-I presence bits cannot serve,
because L1-I evictions are silent. An InvalidateI that enters the core's
ordered instruction-side queue (the same event that kills the SVB copy)
clears every slot of its line, and a probe in that cycle already misses it.
A lookup of the line in the same cycle is kept, because its answer reaches the
L1-I behind the InvalidateI. The cleared slot stays in the ring and is
overwritten in turn.

Replacing a stream increments its generation and clears its count of blocks
ahead. Prefetch and log read IDs (``pb_prefetch_id_t``) carry the stream,
its generation and, for a prefetch, the SVB entry. The SVB entry records the
stream and generation too. An ending, or log
data, whose generation differs from the stream's current one does not touch
the stream. Otherwise each ending lowers the count of blocks ahead by one, so
the allowance cannot leak. A stream becomes most recently active when it is
allocated and when one of its blocks is consumed.

A paused stream resumes when its paused block is consumed or skipped. If that
block ends in any other way, the stream stays paused until it is replaced. A
skip lowers the count of blocks ahead like every other ending, so a stream
over lines that the L1-I holds keeps issuing. When no SVB
entry is free, the stream waits with its request held. The four streams take
turns for the SVB and for the low channel, round robin.

The pointer comes either as an ``LB_POINTER`` beat on the prefetch lane or
with the fetch data, and the engine takes whichever carries a valid pointer.
A pointer beat goes first. A fetch pointer of the same cycle waits one cycle
in a hold register, and a second fetch pointer that finds the register taken
replaces it, so one pointer is lost in that case. A pointer replaces its
stream in the cycle it arrives, and a block consumed in that cycle already
counts. When two streams become active in one cycle, the lower-numbered one
counts as older. A stream whose share lookup is still running (the cycle after
its pointer) is never replaced, and a pointer that finds all four streams so
is dropped. With one pointer taken a cycle, at most one stream is in its
lookup, so only the hold register loses pointers in practice. Both losses are
counted as ``POINTER_LOST``.

The share lookup judges the pointer's line in the cycle the pointer arrives,
with the shares, windows and log capacity of that cycle, and hands the stream
its setup one cycle later. The line must be readable before it is read,
because an index pointer can name a line that the log writer is still packing
or has never written. A read sent to such a line, unchecked, reached it in
nine top-level tests, and the bank reported its random check bits as
``ERR_LOG_DOUBLE``. The lookup runs for the lane pointer and for the held or
fetch pointer at the same time, and for every core's share in parallel. The
line is compared with each bound directly: the share's base and end, and the
base plus the window's acknowledge and pack offsets. For a line that the share
holds, these compares equal the offset compares, so no subtract of the base
comes first. Each compare is a carry-save sum with a carry tree rather than a
ripple carry. The lowest-numbered share that holds the line is picked one-hot,
and the lane beat's decode picks between the two results last. The lookup
register holds the pointer's line with the picked core, base and size, and the
stream's next offset, next line and share end are formed from it in the next
cycle. No adder then lies between the log share registers, which fan out to
the stream engines and log writers of every core, and the lookup register.
With the unit's port budgets, the path from the pointer through the lookup and
the first log read into the low channel register has 36.9 ps of slack at the
slow corner and 450 MHz, and the path into the lookup register 172.6 ps
(``make synth-small PNR_UNIT=pb_stream_engine``, commit ``56adf9b``).

A readable line is read in the pointer's own cycle. The engine loads the read
into the low channel register ahead of the streams' turns, so it leaves the
engine one cycle after the pointer (``tc_stream_lane_pointer``). This needs a
free channel register, or one whose request the channel takes in that cycle,
and no earlier read of the stream number still out. Otherwise the stream asks
for the line when its setup arrives, and the read takes its turn on the low
channel like any other.

A log line is checked in the cycle its second beat arrives from the
crossbar's lane register, and the stream takes it in that cycle. A stream
replaced in that cycle takes nothing from the line. The path from the log
data to the first prefetch is then the stream's FIFO register, the issue and
probe stage, the allocation stage, the prefetch queue and the low channel
register. The FIFO register stays. The check's path into the stream state had
83.3 ps of slack in the unit synthesis of commit ``a827e1d``, and a bypass
would add the issue arbiter and the head multiplexer to that path. The bypass
was not synthesized. The probe and the allocation
stay in separate cycles, so the SVB's compare of all 32 entries and its
replacement choice are not chained through the engine in one cycle.

The first log read of a new stream and its first prefetches carry
``stream_start``. The first prefetches are the first four SVB allocations of
entries from the stream's first log line. An entry of that line that is
skipped or withdrawn before its allocation takes no mark, so a pointer near the
end of its line marks fewer. The next log line is read once four
or fewer entries remain, counting entries taken from the FIFO that have no SVB
entry yet, and this holds while paused too. If that line is not readable, the
stream reads no further line, issues the entries it still holds (skips and
pauses apply as usual), and ends once none is left. These are the fetches just
behind the head of a log that the writer is still packing. While streaming is
disabled, log reads and SVB requests wait. An ending counts only if that SVB
entry still holds one of the stream's blocks, because a 2-bit generation
repeats after four replacements. The SVB reports a discard in the cycle after the
allocation that replaced the block, so a discard in the entry that the stream
itself took in that cycle counts only while the stream has a second block out
in that entry. Otherwise it is the block of an earlier generation with the
same number. A waiting SVB request whose stream was
replaced or ended is withdrawn. A waiting SVB request whose line the core
looks up is withdrawn too and counted as a skip, because its block would
arrive after the core's own fetch and be discarded. If it carried a clear hit
bit, its stream leaves the pause at once.

A stream number has at most one log read in flight. A read outlives the
replacement of its stream, and the generation repeats after four
replacements, so the first read of a new stream waits until any earlier read
of that stream number is back.

A stream that ends is counted once by its cause.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Counter
     - Cause
   * - ``STREAM_END_CHECK``
     - The entry at the pointer differs from the miss address
   * - ``STREAM_END_BAD``
     - A log line came back with ``log_bad`` set
   * - ``STREAM_END_ORDER``
     - A later log line carries another core number or the wrong lap bit
   * - ``STREAM_END_RANGE``
     - No share holds the pointer's line, or the line the stream needs is not
       readable

The low channel arbiter of the core port alternates between the log writer
and the stream engine when both wait, except that an engine request with
``stream_start`` goes first, unless the log writer's request has waited 64
cycles.

The SVB gives the stream engine three services. An allocation takes an entry
for a prefetch (an invalid entry first, otherwise the least recently used valid
one, whose block ends as discarded) and makes it pending with the line, stream
and generation. A probe tells whether a line is held in any state but killed,
so the engine skips the entry. The ending reports carry the stream,
generation and entry of each block that ends, at most one of each kind per
cycle, with the skip as the fifth kind (``END_SKIPPED``).

Log writer
----------

The log writer packs a core's retire reports into one of two twelve-entry line
buffers while the other is being written. A full line goes to log line
``BASE + write pointer`` as ``RQ_LOG_WRITE`` through the low queue of its
bank, with the core number in bits [493:492] and the lap bit in bit 494. The
pointer wraps at ``LINES``, and the lap bit toggles on each wrap. When both
buffers are busy, new reports are dropped and counted. Reset, a change of
the share and a stop of logging restart the writer at pointer 0 with lap
bit 0.

A line becomes readable when the bank acknowledges its write
(``LB_LOG_ACK``), and stays readable until the writer starts packing into it
again. Until the writer first wraps, lines past the newest acknowledged one are
not readable. All stream engines see these limits for all shares.

Each writer publishes its window (``pb_log_window_t``) as offsets from the
share's base. ``pack_ptr`` is the line being packed and ``ack_ptr`` the oldest
line sent and not yet acknowledged, equal to ``pack_ptr`` when none is
outstanding. Acknowledgments can return out of order, because consecutive
lines go to different banks, so ``ack_ptr`` advances only over acknowledged
lines in order. A line at offset ``o`` is readable when the window is active,
``o`` lies outside the circular range from ``ack_ptr`` to ``pack_ptr``
inclusive, and either the writer has wrapped or ``o`` is below ``ack_ptr``.
A line below ``pack_ptr`` was written in the current lap, one above it in the
previous lap.

For each entry it packs, the writer sends an index update ``{line address,
pointer}`` into its eight-entry queue, which drops new updates when full. The
update's ``svb_hit`` is the hit bit of the retired entry, so the bank sets the
core's L1-I bit of a line that the SVB served. The
crossbar moves each update to the bank of the logged line, where the
four-entry index queue drops it again when full. In the tag pipeline an update
rewrites the pointer on a tag hit and is dropped on a miss.

Logging stops for a core whose share is empty or ends past the log capacity,
and ``ERR_LOG_SHARE`` is reported.

Maintenance engine and log resizing
-----------------------------------

The maintenance engine sends walker operations (``pb_walk_req_t``) to the
walker queue of each bank and collects their answers (``pb_walk_rsp_t``).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operation
     - Effect on one set
   * - ``WALK_INIT``
     - Writes the row with all entries invalid, its vectors and pointer clear
       and RRIP at 3. Run over all sets after reset
   * - ``WALK_FLUSH``
     - Back-invalidates, writes back or evicts and invalidates the lines in
       the non-log ways
   * - ``WALK_FLUSH_WAY``
     - The same for one way
   * - ``WALK_CLEAR_WAY``
     - Defined in the package, used by no sequence in this document

An answer is ``WALK_DONE``, ``WALK_RETRY`` when the way is reserved for a fill
(the engine sends the operation again later), or ``WALK_ERROR`` when the row
has an uncorrectable error.

A flush is answered when its line has been pushed toward the writeback
buffer, not when the fabric has completed the WriteBack or Evict. A flushing
command (``FLUSH_ALL``, ``FLUSH_SET_WAY`` or ``GROW_LOG``) must also wait for
the write-backs that the block held when the command was accepted, such as a
victim whose data still waits in the writeback buffer. The engine therefore
drives ``o_wb_collect``, a registered level that the top routes to every bank.
It is high from the cycle after a flushing command is accepted until the first
cycle in which no walker operation is outstanding, and the banks track every
write-back that is live meanwhile (see *MSHRs*). The engine then lowers it and
goes from its walk state to its drain state.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - What the engine does
   * - ``ST_INIT``
     - Runs the initialization walk after reset
   * - ``ST_IDLE``
     - Takes a command
   * - ``ST_SETTLE``
     - Holds the first flush of a grow back (see below), and collects
   * - ``ST_WALK``
     - Sends the walker operations and counts their answers, and collects
   * - ``ST_DRAIN``
     - Skips its first cycle, then waits until no bank shows
       ``o_walk_wb_live``
   * - ``ST_CLOSE``
     - Sets ``done``, and ``error`` if the command failed

The drain skips ``DRAIN_WAIT_CYCLES`` = 1 cycle before it looks at the level.
A write-back that joins in the last cycle of ``o_wb_collect`` reaches the
bank's tracked register a cycle later and its level register a cycle after
that, which is the drain's second cycle. The engine registers each answer and
counts it a cycle later, one cycle after the bank's level has risen for it,
so a line answered last is never missed. Only the end of the command waits.
The walk keeps sending at its own rate, which the two maintenance MSHRs of
each bank bound through ``WALK_RETRY``. The initialization walk sends no line
and collects nothing, and the engine does not wait for the level there.

To grow the logs, the engine sets ``log_pending``, which makes way
``15 - log_ways`` the pending-log way and removes it from all allocation,
including the empty-mask fallback. Its first flush leaves at least
``SETTLE_CYCLES`` = 4 cycles after ``log_pending`` rises, so that the
pending-log way has reached every tag pipeline and no allocation decided
before it can still land in that way. It then flushes that way in all sets of all banks, and when
the drain ends, after the last completion, it raises ``log_ways`` and clears ``log_pending``. To
shrink the logs, ``log_ways`` is lowered at once. The way's tag entries are
already invalid, so it simply becomes allocatable. A log read or write that
reaches a bank for a way that is no longer a log way is answered without
effect. The read comes back with ``log_bad`` set and the write with its
acknowledgment. Software reprograms the shares after a resize completes.

Reset
-----

The top registers ``i_rst_n`` once in ``pb_reset_reg``, and every unit takes
its synchronous reset from that register. The pin itself drives only the
register and the gates that hold the core credits, the fabric readies and
``o_pready`` low at the pins while the pin or the registered reset is low.
These gates cover the cycle in which the pin is low but not yet registered,
and the first cycle in reset, in which the units still run on their state from
before the reset. Valid outputs are not gated. They can still be high in the
first cycle in reset, which the cores and the fabric endpoint ignore, and the
units hold them low from the end of that cycle on.

The units that take chip inputs (``pb_core_port``, ``pb_fabric_if`` and
``pb_regs``) also get the pin itself as ``i_rst_pin_n``, which only their
assertions read. An agent that is reset with the pin can drop a transfer in
the pin's first low cycle, while the registered reset is still high, so the
assertions that check chip inputs are off while the pin or the registered
reset is low. The assertions on the units' own state are off only while the
registered reset is low and in the cycle after it.

The register keeps the reset's input delay off the unit paths. A bank queue's
ready, for example, ANDs the reset with the queue's room and reaches the SVBs
through the crossbar and the core ports. From the pin such paths missed the
clock, and from the register they start at its clock-to-Q. When the registered
reset rises, the maintenance engine starts the initialization walk, and
``init_done`` withholds the credits and fabric readies until the walk ends.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Error
     - Kind reported
     - Action
   * - Tag, correctable
     - ``ERR_TAG_SINGLE``
     - Pipeline stalls a cycle, decides on the corrected row and rewrites it
   * - Tag, correctable again after the rewrite
     - ``ERR_TAG_HARD``
     - As above
   * - Tag, uncorrectable
     - ``ERR_TAG_DOUBLE``
     - The way is treated as invalid and rewritten invalid
   * - Data, correctable
     - ``ERR_DATA_SINGLE``
     - Corrected in the response, the array keeps the error
   * - Data, uncorrectable
     - ``ERR_DATA_DOUBLE``
     - Granule returned as poison and carried into writebacks
   * - Poisoned fill
     - ``ERR_POISON_FILL``
     - Stored as poison, returned as poison, reported once per fill at its
       first poisoned beat
   * - Log line, uncorrectable
     - ``ERR_LOG_DOUBLE``
     - ``log_bad`` set, the stream ends silently
   * - Read data or completion for no live ID
     - ``ERR_FABRIC_ID``
     - Taken and dropped, CompAck sent for read data
   * - Unexpected snoop answer
     - ``ERR_CORE_ANSWER``
     - Dropped
   * - Empty or oversized log share
     - ``ERR_LOG_SHARE``
     - Logging stopped for the core
   * - No way left by the way mask
     - ``ERR_WAY_MASK``
     - Reported by the register block when the condition starts. Misses use
       all non-log ways except the pending one

The tag pipeline registers at most one report a cycle, because a row's
correction cycle (``ERR_TAG_SINGLE``, ``ERR_TAG_HARD``) and its decision
(``ERR_TAG_DOUBLE``) never fall in one cycle. The data pipeline, the MSHRs and
the coherence engine register every report of a cycle as one
``pb_err_report_t``, with the number of reports, the set of their kinds and the
record of highest priority. ``pb_bank`` merges the four units in one registered
stage on ``o_err``. It adds the counts, ORs the kinds and keeps the record in
the order given in *Registers*, Reading the error log. ``pb_regs_errlog`` adds
the counts of the banks and the single reports of the other sources in a
balanced adder tree, ORs the kinds into ``ERR_IRQ_STATUS`` and registers both,
and in the next cycle adds the sum to ``ERR_COUNT`` and records the report of
highest priority.

Bank boundary
-------------

``pb_bank`` takes the parameter ``BANK_ID``. The bank testbench drives these
ports. Arrays are indexed by core ``c`` and lane ``l`` (``pb_lane_e``).

.. list-table::
   :header-rows: 1
   :widths: 40 6 22 32

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1 each
     - Clock and reset
   * - ``i_cfg``
     - in
     - ``pb_cfg_t``
     - Configuration from the registers
   * - ``i_fetch_valid[c]``, ``o_fetch_ready[c]``, ``i_fetch_req[c]``
     - in, out, in
     - ``pb_bank_req_t``
     - Fetch queue input
   * - ``i_data_valid[c]``, ``o_data_ready[c]``, ``i_data_req[c]``,
       ``i_data_line[c]``
     - in, out, in, in
     - ``pb_bank_req_t``, ``pb_line_t``
     - Data queue input, with the line of a WriteBack
   * - ``i_low_valid[c]``, ``o_low_ready[c]``, ``i_low_req[c]``,
       ``i_low_line[c]``
     - in, out, in, in
     - ``pb_bank_req_t``, ``pb_line_t``
     - Low queue input, with the line of a log write
   * - ``i_index_valid``, ``i_index_req``
     - in
     - ``pb_bank_req_t``
     - Index update, no ready, dropped and counted when the queue is full
   * - ``i_promote_valid``, ``i_promote``
     - in
     - ``pb_promote_t``
     - A claimed SVB entry raises its prefetch to demand
   * - ``o_lane_valid[c][l]``, ``o_lane_beat[c][l]``, ``i_lane_ready[c][l]``
     - out, out, in
     - ``pb_lane_beat_t``
     - Response lanes, the two beats of a line contiguous
   * - ``i_snoop_rsp_valid[c]``, ``i_snoop_rsp[c]``
     - in
     - ``pb_bank_snoop_rsp_t``
     - Snoop answer as a whole line, never stalled
   * - ``o_fab_req_valid``, ``i_fab_req_ready``, ``o_fab_req``
     - out, in, out
     - ``pb_fab_req_t``
     - Reads and maintenance requests
   * - ``o_wb_valid``, ``i_wb_ready``, ``o_wb``
     - out, in, out
     - ``pb_wb_push_t``
     - WriteBack, WriteClean or Evict with its line into the writeback
       buffer, which sends request and data
   * - ``i_fab_data_valid``, ``i_fab_data``
     - in
     - ``pb_fab_data_in_t``
     - Read data, always accepted
   * - ``i_fab_comp_valid``, ``i_fab_comp``
     - in
     - ``pb_fab_comp_t``
     - Completions, always accepted
   * - ``i_ext_snoop_valid``, ``o_ext_snoop_ready``, ``i_ext_snoop``
     - in, out, in
     - ``pb_fab_snoop_t``
     - External snoop
   * - ``o_ext_snoop_rsp_valid``, ``i_ext_snoop_rsp_ready``,
       ``o_ext_snoop_rsp``
     - out, in, out
     - ``pb_ext_snoop_rsp_t``
     - External snoop answer
   * - ``o_comp_ack_valid``, ``i_comp_ack_ready``, ``o_comp_ack``
     - out, in, out
     - ``pb_fab_id_t``
     - CompAck to send
   * - ``o_stray_hold``
     - out
     - 1
     - The stray CompAck queue is nearly full, registered. No read data may
       reach the bank in the cycle after a cycle in which it is high
   * - ``i_comp_ack_done_valid``, ``i_comp_ack_done``
     - in
     - 1, ``pb_mshr_t``
     - A CompAck of this MSHR has left on the fabric pins
   * - ``i_walk_valid``, ``o_walk_ready``, ``i_walk``
     - in, out, in
     - ``pb_walk_req_t``
     - Walker operation
   * - ``o_walk_rsp_valid``, ``o_walk_rsp``
     - out
     - ``pb_walk_rsp_t``
     - Walker answer
   * - ``i_wb_collect``
     - in
     - 1
     - The maintenance engine collects write-backs for a flushing command
   * - ``o_walk_wb_live``
     - out
     - 1
     - A maintenance MSHR, or an MSHR whose write-back was live while
       ``i_wb_collect`` was high, still owns its write-back, registered
   * - ``o_events``
     - out
     - ``pb_bank_events_t``
     - Event pulses for the counters
   * - ``o_err_valid``, ``o_err``
     - out
     - ``pb_err_report_t``
     - Error reports of the cycle, registered

Bank messages
~~~~~~~~~~~~~

.. list-table:: ``pb_bank_req_t`` (130 bits)
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Width
     - Meaning
   * - ``core``
     - 2
     - Requesting core
   * - ``op``
     - 4
     - ``pb_req_op_e``
   * - ``id``
     - 9
     - Fetch or data ID zero-extended, ``pb_prefetch_id_t`` for a prefetch or
       log read, zero for a log write or index update
   * - ``addr``
     - 40
     - Line address, unused by log operations
   * - ``demand``
     - 1
     - Fetch: a demand miss, so the index pointer is returned. Prefetch:
       claimed before it was sent
   * - ``stream_start``
     - 1
     - Prefetch or log read: one of a new stream's first entries
   * - ``svb_hit``
     - 1
     - Index update: the logged fetch was served from the SVB
   * - ``victim_valid``
     - 1
     - Fetch: the fetch names an L1-I victim
   * - ``victim``
     - 40
     - Fetch: line address of the L1-I victim
   * - ``log_line``
     - 13
     - Log line of a log read or write
   * - ``idx_ptr``
     - 18
     - New pointer of an index update

``pb_req_op_e`` values are ``RQ_FETCH`` (0), ``RQ_READ_SHARED`` (1),
``RQ_READ_UNIQUE`` (2), ``RQ_UPGRADE`` (3), ``RQ_WRITEBACK`` (4),
``RQ_CBO_CLEAN`` (5), ``RQ_CBO_FLUSH`` (6), ``RQ_CBO_INVAL`` (7),
``RQ_PREFETCH`` (8), ``RQ_LOG_READ`` (9), ``RQ_LOG_WRITE`` (10),
``RQ_INDEX_UPDATE`` (11) and ``RQ_NOTICE`` (12), whose ``addr`` is the victim
line. ``pb_prefetch_id_t`` holds ``stream`` (2), ``gen``
(2) and ``entry`` (5).

.. list-table:: ``pb_lane_beat_t`` (339 bits)
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Width
     - Meaning
   * - ``kind``
     - 4
     - ``pb_lane_kind_e``
   * - ``id``
     - 9
     - ID of the request answered
   * - ``addr``
     - 40
     - Line address
   * - ``tracker``
     - 3
     - Tracker of a snoop, forms the snoop tag with the bank number
   * - ``grant``
     - 2
     - ``pb_grant_e`` of ``LB_DATA`` and ``LB_ACK``
   * - ``idx_ptr``
     - 18
     - Index pointer returned with ``LB_FETCH_DATA`` of a demand fetch
   * - ``log_bad``
     - 1
     - ``LB_LOG_DATA`` has an uncorrectable error or names no log way
   * - ``beat``
     - 1
     - Beat number
   * - ``last``
     - 1
     - Last beat of the message, set on one-transfer messages
   * - ``data``
     - 256
     - Beat data
   * - ``poison``
     - 4
     - Beat poison

``pb_lane_kind_e`` values are ``LB_FETCH_DATA`` (0), ``LB_INVALIDATE_I``
(1), ``LB_PREFETCH_DATA`` (2), ``LB_PREFETCH_DROP`` (3), ``LB_LOG_DATA`` (4),
``LB_LOG_ACK`` (5), ``LB_DATA`` (6), ``LB_ACK`` (7), ``LB_SNOOP_SHARED`` (8),
``LB_SNOOP_INV_D`` (9), ``LB_PREFETCH_SKIP`` (10) and ``LB_POINTER`` (11). The lanes are ``LANE_FETCH`` (0),
``LANE_PREFETCH`` (1) and ``LANE_DATA`` (2).

.. list-table:: Other bank messages
   :header-rows: 1
   :widths: 24 76

   * - Structure
     - Fields
   * - ``pb_promote_t``
     - ``core`` (2), ``addr`` (40), ``victim_valid`` (1), ``victim`` (40)
   * - ``pb_bank_snoop_rsp_t``
     - ``core`` (2), ``tracker`` (3), ``kind`` (2), ``has_data`` (1), ``line``
       (``pb_line_t``, 512 data and 8 poison bits)
   * - ``pb_wb_push_t``
     - ``txn`` (``pb_txn_id_t``, 7, reduced 5), ``op``
       (``pb_fab_req_op_e``), ``addr`` (40), ``line`` (``pb_line_t``)
   * - ``pb_ext_snoop_rsp_t``
     - ``id`` (8), ``src`` (``SNRSP_NO_DATA`` 0, ``SNRSP_DATA`` 1,
       ``SNRSP_WB_BUF`` 2), ``wb_txn`` (``pb_txn_id_t``), ``kept_shared``
       (1), ``cancel_wb`` (1), ``line`` (``pb_line_t``)
   * - ``pb_walk_req_t``
     - ``op`` (``pb_walk_op_e``, 3), ``set``, ``way`` (4)
   * - ``pb_walk_rsp_t``
     - ``status`` (``WALK_DONE`` 0, ``WALK_RETRY`` 1, ``WALK_ERROR`` 2),
       ``set``, ``way``
   * - ``pb_err_rec_t``
     - ``kind`` (``pb_err_kind_e``, 4), ``bank``, ``core`` (2), ``set``,
       ``way`` (4), ``addr`` (40)
   * - ``pb_err_report_t``
     - ``count`` (``ERR_COUNT_W``, 4), the number of reports, at most
       ``ERR_BANK_REPORTS`` = 9 (tag 1, data 2, MSHRs 2, coherence
       ``NUM_CORES``), ``kinds`` (16, bit ``k`` set for a report of kind
       ``k``), ``rec`` (``pb_err_rec_t``), the record of highest priority
   * - ``pb_cfg_t``
     - ``stream_en`` (4), ``log_en`` (4), ``mem_fill_en`` (1), ``log_ways``
       (2), ``log_pending`` (1), ``way_mask`` (4 x 16), ``log_share`` (4 x
       ``pb_log_share_t``, which holds ``base`` (13) and ``lines`` (14))
   * - ``pb_bank_events_t``
     - One pulse each: ``access``, ``hit``, ``miss``, ``fill``,
       ``writeback``, ``ext_snoop``, ``back_invalidate``, ``index_update``,
       ``index_drop``, ``prefetch_drop``, ``prefetch_aged``,
       ``tag_corrected``, ``data_corrected``, ``uncorrectable``,
       ``mshr_full``, ``victim_notice``, ``notice_drop``, ``prefetch_skip``

The walker operation codes are ``WALK_INIT`` (0), ``WALK_FLUSH`` (1),
``WALK_FLUSH_WAY`` (2) and ``WALK_CLEAR_WAY`` (3). A ``log_ways`` value of 3
is reserved.
