Interface
=========

``pb_l2_top`` is the shared L2 cache of one cluster of four RV64 cores. It
holds 4 MiB in eight banks of 16 ways with 64-byte lines, and it is inclusive
of the L1-I, L1-D and streamed value buffer (SVB) of each core. Each
core's retired instruction misses are written into logs kept in reserved L2
ways, and per-core SVBs replay those logs ahead of the fetch unit. Streaming
changes only when a line arrives and the ``streamed`` flag that comes with it,
never the value that a fetch or load returns.

This document describes what you see at the ports: the signals, the
handshakes, what each request gets back, and the outcome wherever two requests
meet on one line or resource. The types are those of ``pb_pkg``. A packed
structure is listed from its most significant field down, as it is declared.

All ports are synchronous to ``i_clk`` and is sampled on its rising edge. The
block has one clock and one synchronous, active-low reset. The reduced build
(define ``PB_CFG_SMALL``) has the same ports. It changes only the number of
banks and sets and the widths derived from them, which are noted where a port
field depends on them.

Addresses
---------

A physical address has 46 bits. The ports carry the 40-bit line address
(``PA[45:6]``, type ``pb_line_addr_t``). The block treats all addresses as
cacheable memory and has no uncached path. The low bits of the line address
select the bank and the bits above them the set.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Field
     - Full build (8 banks, 512 sets)
     - Reduced build (2 banks, 256 sets)
   * - Bank
     - line address [2:0]
     - line address [0]
   * - Set within the bank
     - line address [11:3]
     - line address [8:1]
   * - Tag
     - line address [39:12], 28 bits
     - line address [39:9], 31 bits
   * - Capacity
     - 4 MiB, 65,536 lines
     - 512 KiB, 8,192 lines

A line moves as two 256-bit beats. Beat ``b`` holds line bits
``[256b+255:256b]``, and bit ``g`` of a beat's ``poison`` field covers data
bits ``[64g+63:64g]`` of that beat. Beat 0 always comes first.

Ports
-----

Per-core signals are arrays indexed by core number, ``NUM_CORES`` = 4.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Block clock, 450 MHz
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low, registered once at the input
   * - ``o_irq``
     - out
     - 1
     - Error interrupt, level, active high

Core ports
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 6 22 38

   * - Signal
     - Dir
     - Type (width)
     - Meaning
   * - ``i_fetch_valid[NUM_CORES]``
     - in
     - 1
     - Fetch request present
   * - ``i_fetch_req[NUM_CORES]``
     - in
     - ``pb_fetch_req_t`` (87)
     - Fetch request, with the L1-I victim
   * - ``o_fetch_credit[NUM_CORES]``
     - out
     - 1
     - One-cycle pulse that returns one fetch credit
   * - ``o_fetch_rsp_valid[NUM_CORES]``
     - out
     - 1
     - Fetch response beat present
   * - ``o_fetch_rsp[NUM_CORES]``
     - out
     - ``pb_fetch_rsp_t`` (267)
     - Fetch response beat
   * - ``i_data_valid[NUM_CORES]``
     - in
     - 1
     - Data request transfer present
   * - ``i_data_req[NUM_CORES]``
     - in
     - ``pb_data_req_t`` (309)
     - Data request, with write data for a WriteBack
   * - ``o_data_credit[NUM_CORES]``
     - out
     - 1
     - One-cycle pulse that returns one data credit
   * - ``o_data_rsp_valid[NUM_CORES]``
     - out
     - 1
     - Data response transfer present
   * - ``o_data_rsp[NUM_CORES]``
     - out
     - ``pb_data_rsp_t`` (269)
     - Data response
   * - ``o_snoop_valid[NUM_CORES]``
     - out
     - 1
     - Snoop to the core present
   * - ``o_snoop[NUM_CORES]``
     - out
     - ``pb_snoop_t`` (48, reduced 46)
     - Snoop
   * - ``i_snoop_credit[NUM_CORES]``
     - in
     - 1
     - One-cycle pulse that returns one snoop credit to the block
   * - ``i_snoop_rsp_valid[NUM_CORES]``
     - in
     - 1
     - Snoop response transfer present
   * - ``i_snoop_rsp[NUM_CORES]``
     - in
     - ``pb_snoop_rsp_t`` (270, reduced 268)
     - Snoop response, with data when the L1-D line was modified
   * - ``i_retire_valid[NUM_CORES]``
     - in
     - 1
     - Retired instruction miss present
   * - ``i_retire[NUM_CORES]``
     - in
     - ``pb_retire_t`` (41)
     - Retired instruction miss

Fabric port
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 6 26 42

   * - Signal
     - Dir
     - Type (width)
     - Meaning
   * - ``o_fab_req_valid``
     - out
     - 1
     - Request out present
   * - ``i_fab_req_ready``
     - in
     - 1
     - Fabric takes the request
   * - ``o_fab_req``
     - out
     - ``pb_fab_req_t`` (52)
     - Read, write, evict or cache maintenance request
   * - ``o_fab_dout_valid``
     - out
     - 1
     - Data out beat present
   * - ``i_fab_dout_ready``
     - in
     - 1
     - Fabric takes the beat
   * - ``o_fab_dout``
     - out
     - ``pb_fab_data_out_t`` (270)
     - Write data or snoop data beat
   * - ``i_fab_snp_valid``
     - in
     - 1
     - Snoop in present
   * - ``o_fab_snp_ready``
     - out
     - 1
     - Block takes the snoop
   * - ``i_fab_snp``
     - in
     - ``pb_fab_snoop_t`` (49)
     - Snoop from the home
   * - ``o_fab_rsp_valid``
     - out
     - 1
     - Response out present
   * - ``i_fab_rsp_ready``
     - in
     - 1
     - Fabric takes the response
   * - ``o_fab_rsp``
     - out
     - ``pb_fab_rsp_out_t`` (11)
     - Snoop response or CompAck
   * - ``i_fab_din_valid``
     - in
     - 1
     - Read data beat present
   * - ``o_fab_din_ready``
     - out
     - 1
     - Block takes the beat
   * - ``i_fab_din``
     - in
     - ``pb_fab_data_in_t`` (271)
     - Read data beat with the granted state
   * - ``i_fab_comp_valid``
     - in
     - 1
     - Completion present
   * - ``o_fab_comp_ready``
     - out
     - 1
     - Block takes the completion
   * - ``i_fab_comp``
     - in
     - ``pb_fab_comp_t`` (8)
     - Completion of a write, evict or cache maintenance request

APB
~~~

The register port is an APB3 slave with a 12-bit address and 32-bit data.
``PSTRB`` and ``PPROT`` are not present, so a write sets a whole register.
The registers themselves are described in *Registers*.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_psel``
     - in
     - 1
     - Slave selected
   * - ``i_penable``
     - in
     - 1
     - Access phase
   * - ``i_pwrite``
     - in
     - 1
     - Write when high, read when low
   * - ``i_paddr``
     - in
     - 12
     - Byte address. An unaligned address is answered with ``PSLVERR``
   * - ``i_pwdata``
     - in
     - 32
     - Write data
   * - ``o_prdata``
     - out
     - 32
     - Read data, valid while ``o_pready`` is high in the access phase
   * - ``o_pready``
     - out
     - 1
     - Access completes. Every access takes three cycles in the access
       phase, with two wait states, as *Registers* describes
   * - ``o_pslverr``
     - out
     - 1
     - Error response, given in the cases that *Registers* lists under Bus
       access

Messages
--------

Core port messages
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 14 10 54

   * - Structure
     - Field
     - Width
     - Meaning
   * - ``pb_fetch_req_t``
     - ``id``
     - 5
     - Request ID, returned in the response
   * -
     - ``addr``
     - 40
     - Line address
   * -
     - ``next_line``
     - 1
     - Set for the L1-I next-line prefetcher, clear for a demand miss
   * -
     - ``victim_valid``
     - 1
     - The L1-I gives up ``victim`` to make room for this line
   * -
     - ``victim``
     - 40
     - Line address of the L1-I victim, in the bank of ``addr``. Ignored
       when ``victim_valid`` is clear
   * - ``pb_fetch_rsp_t``
     - ``id``
     - 5
     - ID of the request
   * -
     - ``beat``
     - 1
     - Beat number
   * -
     - ``data``
     - 256
     - Beat data
   * -
     - ``poison``
     - 4
     - One bit per 64-bit granule of the beat
   * -
     - ``streamed``
     - 1
     - The SVB served the line. Equal on both beats
   * - ``pb_data_req_t``
     - ``id``
     - 5
     - Request ID, returned in the response
   * -
     - ``op``
     - 3
     - ``pb_data_op_e``
   * -
     - ``addr``
     - 40
     - Line address
   * -
     - ``beat``
     - 1
     - Beat number of a WriteBack transfer, 0 otherwise
   * -
     - ``data``
     - 256
     - WriteBack beat data, ignored for other operations
   * -
     - ``poison``
     - 4
     - WriteBack beat poison, ignored for other operations
   * - ``pb_data_rsp_t``
     - ``id``
     - 5
     - ID of the request
   * -
     - ``kind``
     - 1
     - ``pb_data_rsp_kind_e``
   * -
     - ``grant``
     - 2
     - ``pb_grant_e``, equal on both beats
   * -
     - ``beat``
     - 1
     - Beat number, 0 for an Ack
   * -
     - ``data``
     - 256
     - Beat data, no meaning for an Ack
   * -
     - ``poison``
     - 4
     - Beat poison, no meaning for an Ack
   * - ``pb_snoop_t``
     - ``kind``
     - 2
     - ``pb_snoop_kind_e``
   * -
     - ``tag``
     - 6 (reduced 4)
     - ``{bank, tracker}`` of the operation, returned unchanged in the
       response
   * -
     - ``addr``
     - 40
     - Line address
   * - ``pb_snoop_rsp_t``
     - ``tag``
     - 6 (reduced 4)
     - Tag of the snoop answered
   * -
     - ``kind``
     - 2
     - Kind of the snoop answered, as it was sent
   * -
     - ``has_data``
     - 1
     - The response carries the line. Equal on both beats
   * -
     - ``beat``
     - 1
     - Beat number, 0 without data
   * -
     - ``data``
     - 256
     - Beat data, ignored without data
   * -
     - ``poison``
     - 4
     - Beat poison, ignored without data
   * - ``pb_retire_t``
     - ``addr``
     - 40
     - Line address of the retired instruction miss
   * -
     - ``svb_hit``
     - 1
     - The ``streamed`` flag of the response that served the miss

Fabric messages
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 14 10 54

   * - Structure
     - Field
     - Width
     - Meaning
   * - ``pb_fab_req_t``
     - ``id``
     - 8
     - Transaction ID (see below)
   * -
     - ``op``
     - 3
     - ``pb_fab_req_op_e``
   * -
     - ``addr``
     - 40
     - Line address
   * -
     - ``prefetch``
     - 1
     - A read made for a stream prefetch, which the home may serve at low
       priority
   * - ``pb_fab_data_out_t``
     - ``kind``
     - 1
     - ``pb_fab_data_kind_e``
   * -
     - ``id``
     - 8
     - Transaction ID of the write, or ID of the snoop answered
   * -
     - ``beat``
     - 1
     - Beat number
   * -
     - ``data``
     - 256
     - Beat data
   * -
     - ``poison``
     - 4
     - Beat poison
   * - ``pb_fab_snoop_t``
     - ``id``
     - 8
     - Snoop ID chosen by the home
   * -
     - ``op``
     - 1
     - ``pb_fab_snoop_op_e``
   * -
     - ``addr``
     - 40
     - Line address
   * - ``pb_fab_rsp_out_t``
     - ``kind``
     - 1
     - ``pb_fab_rsp_kind_e``
   * -
     - ``id``
     - 8
     - Snoop ID for a snoop response, transaction ID of the read for a
       CompAck
   * -
     - ``has_data``
     - 1
     - Snoop response only. Two data-out beats with the snoop ID carry the
       line
   * -
     - ``kept_shared``
     - 1
     - Snoop response only. The cluster keeps a shared copy
   * - ``pb_fab_data_in_t``
     - ``id``
     - 8
     - Transaction ID of the read
   * -
     - ``beat``
     - 1
     - Beat number
   * -
     - ``state``
     - 2
     - ``pb_fab_state_e``, equal on both beats
   * -
     - ``data``
     - 256
     - Beat data
   * -
     - ``poison``
     - 4
     - Beat poison
   * - ``pb_fab_comp_t``
     - ``id``
     - 8
     - Transaction ID of the request completed

Encodings
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 8 24 44

   * - Type
     - Value
     - Name
     - Meaning
   * - ``pb_data_op_e``
     - 0
     - ``DOP_READ_SHARED``
     - Read for an L1-D fill
   * -
     - 1
     - ``DOP_READ_UNIQUE``
     - Read with ownership
   * -
     - 2
     - ``DOP_UPGRADE``
     - Ownership of a line the core holds shared
   * -
     - 3
     - ``DOP_WRITEBACK``
     - Write back a modified line, two transfers
   * -
     - 4
     - ``DOP_CBO_CLEAN``
     - Zicbom ``cbo.clean``
   * -
     - 5
     - ``DOP_CBO_FLUSH``
     - Zicbom ``cbo.flush``
   * -
     - 6
     - ``DOP_CBO_INVAL``
     - Zicbom ``cbo.inval``
   * -
     - 7
     - (reserved)
     - Not to be sent
   * - ``pb_data_rsp_kind_e``
     - 0
     - ``DRSP_DATA``
     - Two beats of line data
   * -
     - 1
     - ``DRSP_ACK``
     - One transfer without data
   * - ``pb_grant_e``
     - 0
     - ``GRANT_NONE``
     - No permission granted (WriteBack and Cbo answers)
   * -
     - 1
     - ``GRANT_SHARED``
     - The core may hold the line in S
   * -
     - 2
     - ``GRANT_UNIQUE``
     - The core may hold the line in E
   * -
     - 3
     - (reserved)
     - Not sent
   * - ``pb_snoop_kind_e``
     - 0
     - ``SNP_INVALIDATE_I``
     - Drop the line from the L1-I
   * -
     - 1
     - ``SNP_SHARED``
     - Keep the L1-D line in S at most
   * -
     - 2
     - ``SNP_INVALIDATE_D``
     - Drop the line from the L1-D
   * -
     - 3
     - (reserved)
     - Not sent
   * - ``pb_fab_req_op_e``
     - 0
     - ``FREQ_READ_SHARED``
     - Read, any state may be granted
   * -
     - 1
     - ``FREQ_READ_UNIQUE``
     - Read with ownership
   * -
     - 2
     - ``FREQ_WRITEBACK``
     - Write a modified line back and give it up
   * -
     - 3
     - ``FREQ_WRITE_CLEAN``
     - Write a modified line back and keep it clean
   * -
     - 4
     - ``FREQ_EVICT``
     - Give up a line, no data
   * -
     - 5
     - ``FREQ_CLEAN_SHARED``
     - Make memory current, copies may stay
   * -
     - 6
     - ``FREQ_CLEAN_INVALID``
     - Make memory current and remove every copy
   * -
     - 7
     - ``FREQ_MAKE_INVALID``
     - Remove every copy, modified data may be lost
   * - ``pb_fab_snoop_op_e``
     - 0
     - ``FSNP_SHARED``
     - The cluster may keep a shared copy
   * -
     - 1
     - ``FSNP_UNIQUE``
     - The cluster must give up the line
   * - ``pb_fab_state_e``
     - 0
     - ``FST_SHARED``
     - Clean, other clusters may hold copies (S)
   * -
     - 1
     - ``FST_UNIQUE``
     - Clean and held by no other cluster (E)
   * -
     - 2
     - ``FST_UNIQUE_DIRTY``
     - Held by no other cluster, memory is stale (M)
   * -
     - 3
     - (reserved)
     - Not to be sent
   * - ``pb_fab_rsp_kind_e``
     - 0
     - ``FRSP_SNOOP``
     - Snoop response
   * -
     - 1
     - ``FRSP_COMP_ACK``
     - Read data received and installed
   * - ``pb_fab_data_kind_e``
     - 0
     - ``FDAT_WRITE``
     - Data of a WriteBack or WriteClean
   * -
     - 1
     - ``FDAT_SNOOP``
     - Data of a snoop response

Handshakes and credits
----------------------

Credited core channels
~~~~~~~~~~~~~~~~~~~~~~

The fetch and data request channels are credited. A core starts with zero
credits on each channel. When the block is ready after reset it hands out
``FETCH_CREDITS`` = 8 fetch credits and ``DATA_CREDITS`` = 8 data credits as
pulses on ``o_fetch_credit`` and ``o_data_credit``, one per cycle. A pulse in
cycle *t* lets the core send from cycle *t* + 1. Each request costs one
credit, and a WriteBack costs one credit for both of its transfers. A credit
comes back when the request leaves the port's input buffer, not when it is
answered, so the number of requests in flight is limited by the ID space
rather than by the credits. A core must keep the IDs of its outstanding
requests distinct within each channel and may reuse an ID once the last beat
of its answer has arrived. Sending without a credit is a protocol error whose
outcome is undefined.

Uncredited core channels
~~~~~~~~~~~~~~~~~~~~~~~~

Fetch responses, data responses, snoop responses and retire reports have no
backpressure. The core must take a fetch response beat, a data response beat
and a snoop in any cycle, and the block takes a snoop response and a retire
report in any cycle. Each of these channels carries at most one transfer per
cycle per core. A two-beat message takes two consecutive cycles, beat 0 first,
and messages on one channel never interleave.

Snoops to a core are credited the other way. The block holds
``SNOOP_CREDITS`` = 4 credits per core when it leaves reset, so the core needs
a four-entry snoop buffer. Each snoop of any kind costs one credit, and the core
returns one pulse on ``i_snoop_credit`` for each snoop it takes out of its
buffer. The core must answer snoops and return their credits without waiting
for any of its requests.

Fabric channels
~~~~~~~~~~~~~~~

The fabric channels use valid and ready. A transfer happens in a cycle in
which both are high. Once valid is high it stays high, with its payload
unchanged, until the transfer happens. Ready may depend on valid. The block
keeps these rules on its outputs and expects the fabric to keep them on its
inputs.

The block takes read data, completions and snoops without depending on its
own outstanding requests. ``o_fab_din_ready`` and ``o_fab_comp_ready`` can be
low only during reset, during the tag initialization walk, or for a bounded
number of cycles of internal contention. ``o_fab_din_ready`` can also be low
while the block owes CompAcks for stray read data (see Reset) that the
response channel has not yet taken, so read data waits until the fabric takes
them. ``o_fab_snp_ready`` can also be low while the bank that owns the line
is working on earlier snoops, which depends only on the answers of the cores.

Transaction IDs
~~~~~~~~~~~~~~~

A request out carries the ID ``{bank, MSHR, slot}``, zero-extended to 8 bits
(``pb_txn_id_t``). The bank field is 3 bits (1 bit in the reduced build), the
MSHR number 3 bits and the slot 1 bit. Slot 0 (``TXN_READ``) is used by a read
or a cache maintenance request, slot 1 (``TXN_WRITEBACK``) by a WriteBack,
WriteClean or Evict. An ID is live from its request until its completion or
its CompAck, and the block does not reuse it before then. Snoop IDs belong to
the home, and the block only returns them.

Core transactions
-----------------

Fetch
~~~~~

A fetch asks for one line for the L1-I and gets back two beats on the fetch
response channel with the request's ``id``. Fetches are served in any order,
so answers to requests that went to different banks, or to the SVB and a
bank, can return in any order. ``poison`` marks granules whose data is known
to be bad, and ``streamed`` is set when the SVB supplied the line. The core
reports ``streamed`` back as ``svb_hit`` when the missing instruction retires.

A fetch is first looked up in the core's SVB. A hit returns the line from
the SVB. A fetch that finds the line still being prefetched waits for that
prefetch and is then answered from the SVB, also with ``streamed`` set. Any
other fetch goes to the bank that holds the line, and a miss there is read
from the fabric with a ReadShared. A demand fetch (``next_line`` clear) that
misses the SVB can start a stream from the index pointer of its line. A
next-line fetch is served in the same way and at the same priority, but it
does not start a stream. The latency targets are given in *Test plan*, under
measured targets.

A fetch leaves the L1-I presence bit of the core set in the L2 tags. If an
L1-D holds the line in E or M, that L1-D is first downgraded with a
SnoopShared, also when it belongs to the fetching core, and any modified data
it returns is what the fetch receives.

A fetch also names the line that the L1-I gives up to make room for it, in
``victim`` with ``victim_valid`` set. The L1-I drops its victim in the cycle
it sends the request, so from then on it holds no copy of that line until it
fetches it again. A fetch into an empty L1-I way is sent with
``victim_valid`` clear. The L1-I set index contains the bank bits, so the
victim lies in the bank of the fetched line (``victim`` and ``addr`` agree in
line address [2:0], [0] in the reduced build). A victim in another bank is a
protocol error whose outcome is undefined.

L1-I presence
~~~~~~~~~~~~~

The L2 tags keep one L1-I presence bit per core for each line. The bit is
exact, except that a dropped victim notice leaves it set for a line the core
no longer holds. A fetch that the bank serves sets the fetching core's bit,
and every victim clears the core's bit of the victim line. The victim reaches
its bank whichever way the fetch is served, and none of this is visible at the
ports: it costs the core no credit and gets no answer.

.. list-table::
   :header-rows: 1
   :widths: 30 36 34

   * - The fetch
     - Its victim reaches the bank in
     - The L1-I bit of the fetched line is set by
   * - Misses the SVB and goes to the bank
     - The fetch
     - The fetch
   * - Hits a valid SVB entry
     - A notice-only transfer on the bank's fetch channel, sent by the port
       only when the fetch has a victim
     - The index update of the line's retire report
   * - Claims an SVB entry whose prefetch is outstanding
     - The promotion of that prefetch
     - The index update of the line's retire report

The bank applies each victim as a victim notice, a tag-only operation at the
lowest priority beside the index updates. A notice clears the core's L1-I bit
of the victim line and does nothing on a tag miss. The bank drops a notice
when its notice queue is full, and it drops a waiting notice when a fetch, a
promotion or a notice-only transfer of the same core naming the same line
arrives. A notice already in the tag pipeline is ordered against later
operations on its set by the pipeline's set interlock.

The index update of a retire report with ``svb_hit`` set also sets the
reporting core's L1-I bit of the line on a tag hit. The SVB presence bit of a
line stays set after the SVB serves it, so a line served from the SVB is
covered whether or not that update arrives.

A dropped notice is safe. The core can then receive an InvalidateI for a line
it no longer holds, which it answers without data, and a stream prefetch of
that line is answered with a skip (see *Streams*). An InvalidateI still goes
to every core whose L1-I or SVB bit is set for the line.

At 0.25 fetch-channel transfers per bank per cycle with 80 % of the fetch
misses served by the SVB, the tag pipeline needs about 0.87 operations per
bank per cycle before any data traffic. Notices and index updates take the
cycles that the other operations leave and are dropped beyond that. Each bank
counts the notices it applies (``VICTIM_NOTICE``), the notices it drops
(``NOTICE_DROP``) and the prefetches it answers with a skip
(``PREFETCH_SKIP``), beside the index updates it drops (``INDEX_DROP``), as
*Registers* describes.

Data requests
~~~~~~~~~~~~~

A WriteBack is two transfers in consecutive cycles, beat 0 then beat 1, with
the same ``id``, ``op`` and ``addr``. The other operations are one transfer
and its ``beat``, ``data`` and ``poison`` fields are ignored. A core holds its
L1-D lines in MESI states, writes only in E or M, and moves from E to M
silently. It evicts S and E lines silently and M lines with a WriteBack. A
core does not evict a line silently while its Upgrade of that line waits.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Request
     - Answer
     - Effect in the cluster
   * - ReadShared
     - ``DRSP_DATA`` with ``GRANT_UNIQUE`` when no L1-I, SVB or other L1-D
       in the cluster holds the line (the L1-I and SVB of the requesting core
       included) and the cluster holds it in E or M toward the fabric,
       otherwise ``GRANT_SHARED``
     - An L1-D owner of the line is downgraded first with a SnoopShared
   * - ReadUnique
     - ``DRSP_DATA`` with ``GRANT_UNIQUE``
     - Other L1-D copies and all L1-I and SVB copies, the requester's
       included, are invalidated before the answer
   * - Upgrade
     - ``DRSP_ACK`` with ``GRANT_UNIQUE`` if the core still holds the line
       when the answer is made, otherwise ``DRSP_DATA`` with
       ``GRANT_UNIQUE``
     - As ReadUnique
   * - WriteBack
     - ``DRSP_ACK`` with ``GRANT_NONE``
     - The data is written into the L2 if the core is still the owner,
       otherwise it is dropped
   * - CboClean
     - ``DRSP_ACK`` with ``GRANT_NONE`` after the fabric CleanShared
       completes
     - An L1-D owner is downgraded with a SnoopShared, modified data is
       written to memory with a WriteClean, copies stay
   * - CboFlush
     - ``DRSP_ACK`` with ``GRANT_NONE`` after the fabric CleanInvalid
       completes
     - All copies in the cluster are invalidated, the requester's included,
       and modified data is written to memory with a WriteBack
   * - CboInval
     - ``DRSP_ACK`` with ``GRANT_NONE`` after the fabric MakeInvalid
       completes
     - All copies in the cluster are invalidated, the requester's included,
       and modified data is discarded

The presence records that decide the grant of a ReadShared are those in the
tags, and they are conservative. A ReadShared can therefore be answered with
``GRANT_SHARED`` for a line that no other cache holds any longer, for example
after a silent L1-D eviction, a dropped victim notice or an SVB block that the
core has used. A core must accept either grant. ``GRANT_UNIQUE`` is never given
while the tags record another copy.

The decision between Ack and Data for an Upgrade is made when the answer is
produced. If an invalidation took the core's copy while the Upgrade waited,
the answer carries the data. A ReadShared, ReadUnique or Upgrade does not
snoop the L1-D of the core that made it. If the tags still record that core
as a sharer or owner (a silent eviction), the record is simply rewritten.

A Cbo operation always goes to the fabric, also when the cluster does not
hold the line, because other clusters may hold it.

Snoops to a core
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Snoop
     - Sent when
     - Core's answer
   * - InvalidateI
     - A write, a Cbo flush or inval, an eviction, a flush or an external
       SnoopUnique removes a line whose L1-I or SVB presence bit is set for
       the core
     - One transfer without data, once the line is gone from the L1-I
   * - SnoopShared
     - A fetch, a ReadShared, a CboClean or an external SnoopShared meets
       the core's L1-D as owner (E or M)
     - The core keeps the line in S. It answers with the data in two
       transfers if the line was M, otherwise with one transfer without data
   * - SnoopInvalidateD
     - A write by another core, a Cbo flush or inval, an eviction, a flush
       or an external SnoopUnique removes a line that the core's L1-D holds
     - The core drops the line. It answers with the data if the line was M,
       otherwise without data

A core that no longer holds the line answers without data. The presence
records are conservative, so you will see snoops for lines that the core has
already dropped. The block kills any matching SVB entry itself as an
InvalidateI passes through the port, and the core's answer covers both.

One operation can send a core both an InvalidateI and an L1-D snoop for the
same line with the same ``tag``. The core answers each of them once, in any
order, and only the L1-D answer can carry data. Each answer repeats the
``kind`` of the snoop it answers.

Retire log
~~~~~~~~~~

When an instruction whose fetch missed the L1-I retires, the core reports the
line address and the ``streamed`` flag of the response that served it, at most
one report per cycle and in retirement order. Fetches that the L1-I next-line
prefetcher covered are not misses and are not reported. A core with logging
disabled (``LOG_EN`` in *Registers*) may keep reporting, and the block ignores
the reports. Reports that the block cannot hold are dropped and counted.

Fabric transactions
-------------------

Requests out
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 40 34

   * - Request
     - Slot
     - Made for
     - The fabric answers with
   * - ReadShared
     - 0
     - A fetch, a ReadShared or, with memory fills enabled, a prefetch that
       misses the cluster
     - Two read-data beats in any state, then the block sends CompAck
   * - ReadUnique
     - 0
     - A ReadUnique or an Upgrade that finds the cluster without ownership
     - Two read-data beats in ``FST_UNIQUE`` or ``FST_UNIQUE_DIRTY``, then
       the block sends CompAck
   * - WriteBack
     - 1
     - A modified victim, a flushed modified line, or the write of a
       CboFlush
     - A completion
   * - WriteClean
     - 1
     - The write of a CboClean to a modified line
     - A completion
   * - Evict
     - 1
     - A clean victim or flushed clean line (S or E), a WriteBack that a
       SnoopUnique cancelled before it was sent, or a line whose modified
       data a CboInval discards (memory keeps its value)
     - A completion
   * - CleanShared
     - 0
     - CboClean
     - A completion
   * - CleanInvalid
     - 0
     - CboFlush
     - A completion
   * - MakeInvalid
     - 0
     - CboInval
     - A completion

``prefetch`` is set only on a ReadShared made for a stream prefetch that no
demand request had joined when it was sent. Write data leaves on data out as
two beats with ``FDAT_WRITE`` and the request's ID, beat 0 first. Beat 0 never
leaves before the cycle after the request's transfer. The block does not
interleave the beats of two lines on data out. The WriteClean or WriteBack of
a Cbo operation completes before the block sends the matching maintenance
request.

The block has at most one fabric transaction outstanding per line. A read
waits until the WriteBack or Evict of the same line has completed, and a
maintenance request waits until the write that precedes it has completed.

Read data arrives as two beats with the read's ID, beat 0 first. They need not
be in consecutive cycles, and beats of other reads may come between them.
``state`` sets the cluster's state for the line: ``FST_SHARED`` gives S,
``FST_UNIQUE`` gives E and ``FST_UNIQUE_DIRTY`` gives M. The block sends
CompAck once it has written the line's tag.

Snoops in
~~~~~~~~~

A snoop is answered with one response out (``FRSP_SNOOP``, the snoop's ID).
When ``has_data`` is set, two data-out beats with ``FDAT_SNOOP`` and the
snoop's ID follow the response or go with it. Snoop data is always the
cluster's newest value, and the home must treat it as modified data that
memory does not yet hold.

.. list-table::
   :header-rows: 1
   :widths: 26 37 37

   * - Line in the cluster
     - SnoopShared
     - SnoopUnique
   * - Not held, or only a read of it outstanding
     - No data, ``kept_shared`` = 0
     - No data, ``kept_shared`` = 0
   * - S
     - No data, ``kept_shared`` = 1
     - Copies invalidated, no data, ``kept_shared`` = 0
   * - E, no L1-D has modified it
     - Any L1-D owner downgraded, no data, ``kept_shared`` = 1, cluster in S
     - Copies invalidated, no data, ``kept_shared`` = 0
   * - M, E with a modified L1-D copy, or E with a WriteClean of the line
       outstanding
     - Data, ``kept_shared`` = 1, cluster in S and clean
     - Copies invalidated, data, ``kept_shared`` = 0
   * - Not in the tags, in the writeback buffer, WriteBack not yet sent
     - Data from the buffer, ``kept_shared`` = 0, the WriteBack still goes
       out
     - Data from the buffer, ``kept_shared`` = 0, the WriteBack becomes an
       Evict
   * - Not in the tags, in the writeback buffer, WriteBack sent
     - Data from the buffer, ``kept_shared`` = 0
     - Data from the buffer, ``kept_shared`` = 0
   * - Not in the tags, in the writeback buffer as an Evict
     - No data, ``kept_shared`` = 0
     - No data, ``kept_shared`` = 0

The writeback buffer answers only for a line that the tags no longer hold. A
line still in the tags is answered from them, also while a WriteClean of it
is outstanding.

A snoop does not wait for a read, write or maintenance transaction of the
block. It can wait only for an operation on the same line that is collecting
answers from the cores, and it is answered from the state the line has when
the snoop is handled.

Home rules
~~~~~~~~~~

The block relies on the home (the fabric endpoint that serializes requests to
a line) for these rules:

* The home never snoops a line between sending read data for it and receiving
  the CompAck.
* A WriteBack or WriteClean from a cluster that the home no longer records as
  the owner completes without writing memory.
* The home orders a cache maintenance request against other requests to the
  line, and completes it only when all copies outside the cluster have been
  cleaned or removed as the operation requires.
* The home accepts snoop responses, CompAcks and data out without waiting for
  a request of the block to be accepted or answered.
* The home does not complete a WriteBack, WriteClean or Evict of a line while
  a snoop of that line to the block is unanswered. The writeback buffer answers
  such a snoop from the entry, and the entry's ID may be reused once it is
  completed.
* A read data beat carries ``state`` for the operation made, with
  ``FST_UNIQUE`` or ``FST_UNIQUE_DIRTY`` for a ReadUnique.
* After a CleanInvalid or MakeInvalid from the block, the home records the
  block as holding no copy of the line.
* The fabric endpoint is reset with the block. After the reset the home holds
  no transaction open with the block and records it as holding no line.

Ordering
--------

These rules hold at the ports:

* Data requests from one core to one bank are decided in the order they were
  sent, and so are fetches from one core to one line. A fetch can be decided
  ahead of an older fetch of its core to another line while the older one
  waits for its line, because the bank offers two fetches of each core at a
  time. Answers can still return out of order when one of the requests misses.
  The fetch and data channels of one core are not ordered with respect to each
  other, and requests to different banks are not ordered.
* Between one bank and one core, fetch responses and InvalidateI snoops reach
  the pins in the order the bank produced them, and so do data responses and
  L1-D snoops. A snoop does not reach the pins before the last beat of an
  earlier response of the same side from its bank, and the core must apply
  them in pin order. The instruction side and the data side are not ordered
  with respect to each other.
* SVB-hit data and InvalidateI snoops leave the port through one ordered
  queue. The block never drives a fetch response beat and an InvalidateI to
  the same core in the same cycle.
* A write (ReadUnique, Upgrade, CboFlush, CboInval, an eviction, a flush or
  an external SnoopUnique) invalidates all other copies and is answered only
  after all the cores concerned have acknowledged.
* A core keeps an evicted modified line until its WriteBack is acknowledged
  and answers the first snoop to it with the data. From that answer on the
  kept copy is clean, so a later snoop to the line before the acknowledgment
  is answered without data.

Requests that meet
~~~~~~~~~~~~~~~~~~

Requests to one line meet at the bank that holds it, where they are decided one
at a time. The order in which requests from different cores reach that point is
free. A request to a line that another operation holds waits, or joins a read
of the same line already in progress, and then sees the effects of the
operations decided before it.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - Outcome
   * - One line from two cores
     - Served one after the other in a free order. Reads of a line that is
       being fetched from the fabric join that read and are answered when it
       fills. A write that follows a read invalidates the reader's copy.
   * - Fetch against a store (ReadUnique or Upgrade of another core)
     - If the fetch is decided first it gets the old line, and the write then
       sends that core an InvalidateI, which follows the fetch data. If the
       write is decided first, the fetch waits for it, downgrades the new
       owner and gets the new line. Either order is allowed.
   * - Stream prefetch against a store
     - A prefetch decided before the write has set the SVB presence bit, so
       the write's InvalidateI kills the SVB entry whether its data has
       arrived or not. A prefetch decided after the write finds an L1-D owner
       and is dropped. A stale line never reaches the core.
   * - SVB hit against an InvalidateI
     - If the fetch takes the line from the SVB first, the InvalidateI follows
       the two data beats and the core must drop the line after installing it.
       If the InvalidateI passes first, the fetch misses the SVB and is read
       from the L2 after the write.
   * - Fetch hitting an SVB entry whose prefetch is outstanding
     - The fetch claims the entry and waits for the prefetch data. If the
       entry is invalidated or the prefetch is dropped, the fetch is read from
       the L2 instead and ``streamed`` is clear.
   * - Victim notice against a fetch of its line by the same core
     - A notice still waiting is dropped, and the fetch sets the bit. A notice
       already in the tag pipeline clears the bit first, and the fetch then
       sets it. Either way the bit is set while the L1-I holds the line. A
       fetch of the line by another core does not meet the notice, which
       clears only its own core's bit.
   * - Victim notice against a promotion of its line by the same core
     - The promotion drops a notice still waiting, and the promoted prefetch
       is not skipped. The core is answered from the SVB with ``streamed``
       set, and the index update of its retire report sets the L1-I bit.
   * - Victim notice against a notice-only transfer of the same core naming
       the same line
     - The waiting notice is dropped and the newer one is applied, so the
       line's bit is cleared once.
   * - Victim notice against an InvalidateI of its line
     - If the write is decided first, the bit is still set, the core receives
       an InvalidateI and answers it without data, and the notice then finds
       the line gone or the bit clear and does nothing. If the notice is
       applied first, the core receives no InvalidateI unless its SVB bit is
       set.
   * - Victim notice against an eviction of its line
     - The eviction back-invalidates every core whose bit is set, the victim's
       core included, which answers without data. The notice then misses the
       tag, or finds the bit clear on a line filled again, and does nothing.
   * - Stream prefetch against a claim of its entry
     - A prefetch promoted before it reaches the tags is read and answered to
       the claiming fetch with ``streamed`` set. A prefetch already answered
       with a skip when the fetch claims its entry is handled as a drop, and
       the fetch is read from the L2 with ``streamed`` clear. In both cases
       the fetch is answered once.
   * - Skip against an InvalidateI of its entry
     - The InvalidateI kills the entry, and the skip that arrives later ends
       it once, as invalidated. The stream gets its place back once.
   * - Demand request against a prefetch of the same line
     - A demand read joins a prefetch already reading from the fabric and
       raises it to demand priority. One fabric read serves both.
   * - L1-D snoop against the core's WriteBack
     - The core answers the snoop with the data. The WriteBack, now from a
       core that is no longer the owner, is acknowledged and its data dropped.
       A second snoop before that acknowledgment (a SnoopInvalidateD after a
       SnoopShared) finds the kept copy clean and is answered without data.
   * - External snoop against the block's writeback
     - Answered from the writeback buffer as in the snoop table once the tags
       no longer hold the line, otherwise from the tags. A SnoopUnique
       turns a WriteBack not yet sent into an Evict. A WriteBack already sent
       completes at the home without writing memory.
   * - Re-read of a line whose writeback is outstanding
     - The read waits until the fabric completes the WriteBack or Evict, then
       reads the line from the fabric.
   * - External snoop against an outstanding read
     - Answered from the present state, which is the state before the read.
       The read data arrives later, and the home has ordered the read after
       the snoop.
   * - Cbo operation against other traffic
     - Core requests to the line wait until the fabric completes the
       maintenance request. External snoops do not wait and are answered from
       the present state. Other lines are not affected.
   * - Log read against log write
     - A stream reads a log line only after the bank has acknowledged its
       write. A line being overwritten on the writer's next lap is caught by
       the core number and lap bit that each log line carries, and the stream
       reading it ends.
   * - Log resize against traffic
     - Growing the logs first removes the new way from allocation, flushes it
       in all sets under traffic and then makes it a log way. Lines in it
       keep hitting until they are flushed. Shrinking makes the way a normal
       way at once. Log reads and writes that reach a bank for a way that is
       no longer a log way are answered without effect, and streams that
       follow them end. Data is never lost or made stale by a resize.
   * - Any request against the tag initialization walk
     - Cannot happen, because no port takes a request until the walk ends.

Temporal streaming
------------------

Logs
~~~~

Software reserves 0, 1 or 2 ways per bank for the logs and gives each core a
share of log lines, ``[BASE, BASE + LINES)`` (``LOG_SHARE`` in *Registers*).
The log ways are the top ones, way 15 and then way 14. A log holds
``12 x LINES`` entries. Each core's retire reports are packed twelve to a
line and written to the core's share in order, wrapping at the end of the
share. Log line ``L`` is placed as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Place
     - Full build
     - Reduced build
   * - Bank
     - ``L[2:0]``
     - ``L[0]``
   * - Set
     - ``L[11:3]``
     - ``L[8:1]``
   * - Way
     - 15 - ``L[12]``
     - 15 - ``L[9]``
   * - Lines per log way
     - 4,096
     - 512

The log capacity is the number of log ways times the lines per log way. A
share that is empty or ends past the capacity stops that core's logging and
is reported as a configuration error.

.. list-table:: Log line layout
   :header-rows: 1
   :widths: 22 78

   * - Bits
     - Content
   * - ``[41k+40:41k+1]``
     - Entry ``k`` (0 to 11), line address of the retired miss
   * - ``[41k]``
     - Entry ``k``, hit bit (the ``svb_hit`` of the report)
   * - ``[493:492]``
     - Number of the core that wrote the line
   * - ``[494]``
     - Lap bit, toggled each time the core's write position wraps
   * - ``[511:495]``
     - Zero

Index pointer
~~~~~~~~~~~~~

Each L2 tag holds an index pointer to the most recent log entry of its line in
any core's log (``pb_idx_ptr_t``, 18 bits). The pointer is rewritten for each
logged entry whose line is in the L2 at that moment. Updates that find the
line absent, or that meet full queues, are dropped.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - [17]
     - The pointer is set
   * - ``line``
     - [16:4]
     - Log line number, 13 bits in both builds
   * - ``slot``
     - [3:0]
     - Entry within the line, 0 to 11

Streams
~~~~~~~

A demand fetch that misses the SVB and finds a valid pointer starts a stream
for its core, if streaming is enabled for it. This includes a demand fetch
that claimed an entry whose prefetch was then killed, dropped or skipped,
because that fetch is read from the L2 like a miss. The stream reads the log
line at the pointer and follows it only if the entry there equals the miss
address and the line has no uncorrectable error. It then prefetches the logged
lines that follow into the SVB, keeping four blocks prefetched and not yet
used, and reads the next log lines of the share as it goes. When the next line
is not yet written, the stream prefetches the entries it has already read and
then ends. It pauses after an entry whose hit bit is clear until that block is
used. A logged line that the SVB already holds, or that is among the last 16
lines the core has asked for (demand and next-line fetches alike, counted as
they are looked up in the SVB), is skipped and not prefetched. Every lookup
takes one of the 16 places, so a line that the core asks for twice holds two
of them. Reset empties the list, and writes to ``STREAM_EN`` or ``LOG_SHARE``
leave it as it is. A line leaves those 16 when an InvalidateI for it enters
the core's ordered instruction-side queue, because the L1-I no longer holds
it, so a stream prefetches it again. A skipped line among those 16 counts as
used, so the stream does not pause on it. A skipped line that only the SVB
holds pauses the stream if its hit bit is clear, until the core looks that
line up. A stream ends silently when a check fails, so a stale pointer into an
overwritten or resized log, or a damaged log line, costs only the prefetches
it no longer makes.

Clearing ``STREAM_EN`` starts no new stream and holds the next prefetch of
each running stream until it is set again. Blocks already in the SVB still
serve fetches. A log is read only while its core's ``LOG_EN`` is set. A stream
that needs a line of a log whose ``LOG_EN`` is clear ends
(``STREAM_END_RANGE``), and setting ``LOG_EN`` again starts that log afresh at
``BASE``.

Each core has four streams. A demand miss that starts a stream replaces a
stream that is paused or has ended before one that is still streaming, and
the least recently active one among those. The blocks and log data still on
their way for a replaced stream carry its old generation. They end, or are
dropped, without changing the count of the new stream.

The bank returns the index pointer of a demand fetch from its tag lookup,
ahead of the data, when the core's prefetch lane has room for it, and with the
data otherwise. The stream reads the pointer's log line only once it has
found that the bank has acknowledged the line's write (see *Requests that
meet*). An index update leaves the log writer with each entry, while the line
is written only when it is full, so a pointer can name a line that is still
being packed or has never been written since reset. Such a line holds random
check bits, and a read of it would report a spurious ``ERR_LOG_DOUBLE``. The
check is made in the cycle the pointer arrives, and on an idle low channel the
first log read leaves one cycle after the pointer.

A new stream's first log read, and the prefetches of the entries read from
that first log line (at most four), go ahead of the older prefetches, log
reads and log writes of its core that wait in the bank. They stay below
demand, and they never go ahead of an entry that has waited 64 cycles since
it arrived in the bank. A prefetch or log entry at the head of its queue that
has waited 64 cycles joins the demand round robin until it is served, so
every entry is served.

Stream prefetches read the L2 only. A prefetch that misses is dropped unless
memory fills are enabled (``MEM_FILL_EN`` in *Registers*), in which case it
reads the fabric with ``prefetch`` set. A prefetch to a line that an L1-D owns
is dropped.

A prefetch of a line whose L1-I bit is set for the stream's core is answered
with a skip and reads no data, because the core already holds the line. The
SVB frees the entry, and a skip is not a streamed block, so it fills nothing
and no fetch is answered from it. The stream counts the entry as used and does
not pause on it. These cases are settled as follows:

* A prefetch that a claiming fetch has promoted is never skipped.
* A skip that finds its entry claimed is handled as a drop. The claiming
  fetch is read from the L2 as demand, and ``streamed`` is clear.
* A skip of an entry already killed by an InvalidateI ends the entry once, as
  the kill.

A stream keeps at most four blocks issued and not yet ended. Every block it
issues ends once, as consumed, discarded by replacement, invalidated, dropped
by the bank or skipped, and each ending gives its place back to the stream
that issued it.

Each SVB holds 32 blocks. A new block takes an invalid entry if there is one,
and otherwise the least recently used entry whose block has arrived and has
not been claimed, and that block ends as discarded. An entry whose prefetch is
still outstanding, or that a fetch has claimed, is never taken. When every
entry is in one of these states, the stream waits with its next block held
until an entry can be taken. If the core looks up the held line meanwhile, the
stream skips that entry, so the line is not prefetched after the core's own
fetch.

A stream paused after an entry with a clear hit bit resumes when that block is
consumed or skipped. A fetch of the line that is looked up before the stream
has taken an SVB entry for the block overtakes it. The stream then skips the
entry and goes on without waiting for the block. If the paused block ends in
any other way, the stream stays paused until it is replaced.

Reset
-----

The block is one reset domain. ``i_rst_n`` must be low for at least one rising
edge of ``i_clk``. The block registers the pin once and resets all of its state
from that register. It enters reset in the cycle after the first edge at which
``i_rst_n`` is sampled low, and it leaves reset in the cycle after the first
edge at which ``i_rst_n`` is sampled high. The registered reset is low in the
cycles in reset and high in all others.

No port is ready while ``i_rst_n`` or the registered reset is low. In every
such cycle the fetch and data credit pulses, ``o_fab_snp_ready``,
``o_fab_din_ready``, ``o_fab_comp_ready`` and ``o_pready`` are low, so these
outputs drop in the same cycle as the pin. From the edge that ends the first
cycle in reset until the block leaves reset, all valid outputs and ``o_irq``
are low as well. Inputs are ignored from the first edge at which the pin is
sampled low until the block leaves reset. In the first cycle in reset the valid
outputs can still be high, so a core or fabric endpoint must ignore them in
that cycle, as it does in the later cycles of the reset.

When the block leaves reset it initializes its tags with a walk over all
sets. During the walk no core credit is handed out and the fabric readies stay
low, so no port except APB takes a transfer. The APB is served from the first
cycle after reset, and ``INIT_DONE`` in *Registers* shows when the walk has
finished. The walk has no fixed length, so wait for the first credit pulse
rather than counting cycles. The first fetch or data request can be sent in the
cycle after the first credit pulse of its channel.

Reset clears the SVBs, streams, queues, MSHRs, snoop trackers, the writeback
buffer and the registers. The walk clears all tags, so no line, presence
record or index pointer survives. The log lines stay in the data array but
nothing points to them any more, and the log ways return to zero with the
registers. Modified data held in the cluster is lost, so the cores and the
fabric endpoint attached to the block must be reset with it. A core is reset
holding no lines, no credits, and an empty snoop buffer.

Read data or a completion that arrives for an ID with no live transaction is
taken, dropped and reported as ``FABRIC_ID``. Stray read data is reported
and counted once, at its beat-1 transfer, and the block still sends one
CompAck after that transfer.

Errors
------

The tag and data arrays carry SECDED codes. Correctable errors are corrected
and change no value at the ports, although a corrected tag costs one cycle.
Uncorrectable data is returned with its granule's ``poison`` bit set, both on
responses to the cores (SVB hits included) and on data out to the fabric.
Poison that arrives with read data, WriteBack data or snoop data is stored and
returned in the same way. A poisoned granule is never reported as good. A fill
whose read data carries poison in one beat or in both is reported once as
``POISON_FILL``.

Stored poison survives one further flipped bit in its 64-bit granule. Such a
granule still reads back poisoned, and the flip is reported as an uncorrectable
data error (``DATA_DOUBLE``). A good granule with two flipped bits is never
corrected and never taken for stored poison. It reads back poisoned and is
reported as ``DATA_DOUBLE`` as well. Three or more flipped bits in one granule
are beyond the code and can be miscorrected.

Data errors are reported for each beat read from the data array. A beat with
corrected granules is reported once as ``DATA_SINGLE``, and a beat with
uncorrectable granules once as ``DATA_DOUBLE`` (``LOG_DOUBLE`` in a log line),
so a beat that holds both kinds is reported twice.

An uncorrectable tag error makes the block treat that way as invalid. The
presence records of the line are lost with it, so copies of that line in the
L1s are no longer tracked. Software learns of it through the error log and
the interrupt.

An uncorrectable error in a log line ends the stream reading it, and is
counted. A snoop answer from a core that matches no snoop outstanding at that
core is dropped and reported as ``CORE_ANSWER``.

Each error is counted and offered to the error log, which holds one record
(kind, bank, core, set, way and line address). ``o_irq`` is high while an
error kind enabled for the interrupt has been seen and not cleared. The error
log, the counters, the kinds and the enables are described in *Registers*.
