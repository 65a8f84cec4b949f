Protocol models
===============

The coherence protocol of a bank is checked with two Murphi models before its
RTL is written. The message model (``dv/murphi/pb_msg.m``) holds one bank's
directory entry, its MSHRs, trackers and writeback buffer, two cores with their
L1-I, L1-D and SVB, the fabric home and one other cluster, all talking through
the channels of *Interface*. The pipeline model (``dv/murphi/pb_pipe.m``) holds
the same bank one level down, as the tag pipeline of *Microarchitecture*
stepped cycle by cycle. Both are checked with rumur, which turns a model into
a C verifier that explores every reachable state.

Running the models
------------------

You run both models with ``make model``, which calls ``dv/murphi/run.sh``. The
script needs ``rumur`` (the Debian package of that name) and ``gcc``. For each
run it generates the verifier into ``build/murphi/``, compiles it with
``gcc -O2 -mcx16``, runs it on one thread under a time limit of 300 s, and
prints the state count. It ends with a line such as ``19 passed, 0 failed``
and exits non-zero if any run fails, stops on an error, or reaches the time
limit. You can change the limit with ``MODEL_TIME_LIMIT`` (in seconds) and the
build folder with ``MODEL_BUILD_DIR``.

A run either has to finish clean or has to find a given counterexample. The
clean runs check the shipped models. The others each copy a model into
``build/murphi/``, undo one rule of the protocol in the copy with ``sed``, and
pass only when the checker reports the expected error. These planted faults
are deliberate test bugs, and they exist only in the copies. The models
themselves always hold the protocol as designed. Each rule that is undone this
way is a named constant near the top of its model (for example
``MATCH_AHEAD`` in the pipeline model), and no such constant stands for a
switch of the design.

When a run fails, the error trace is at the end of
``build/murphi/<run>.log``. It lists the rules fired from reset and the state
variables that each rule changed.

Message model
-------------

The message model contains one line in one bank. Its parts are listed below.

.. list-table::
   :header-rows: 1

   * - Part
     - Contents
   * - Core (2)
     - L1-D in MESI, plus the two writeback states (dirty copy kept until the
       WriteBack is acknowledged, and copy given to a snoop while the
       acknowledgment is still due). L1-I line, which the L1-I can give up as
       the victim of a fetch of another line. One SVB entry (invalid,
       pending, claimed, valid, killed). One fetch and one prefetch.
   * - Port
     - SVB lookup on a fetch, claim of a pending entry with its promotion,
       kill of the entry by a passing InvalidateI, the retry of a claimed
       fetch as demand, the ordered queue toward the core for SVB-hit data
       and forwarded invalidations.
   * - Directory entry
     - Fabric state (I, S, E, M), data, L1-D sharers with the exclusive-owner
       flag, L1-I presence, SVB presence.
   * - Notice queue
     - One waiting victim notice of the line per core.
   * - MSHRs (2)
     - A fabric read with its requester, a victim writeback, or a CMO. The
       address match covers the read line and the victim line.
   * - Trackers
     - One coherence tracker and the tracker reserved for external snoops.
       Each collects core answers and dirty data, then completes.
   * - Writeback buffer
     - One entry, owned by the MSHR that writes it back until the fabric
       completes it.
   * - Fabric home
     - Memory, the owner and sharers of the line, one request served at a
       time.
   * - Other cluster
     - One cache (I, S, E, M and the writeback states) that issues
       ReadShared, ReadUnique and WriteBack, so the home snoops this cluster.

An L2 eviction of the line is modelled as a miss to another line of the set
that chooses this line as its victim. The miss takes an MSHR, and its own read
is not modelled.

In the same way, the L1-I gives the line up as the victim of a fetch of
another line, and only the victim notice of that fetch is modelled. The notice
reaches the bank with the fetch, with the notice-only transfer of an SVB hit,
or with the promotion of a claimed entry. Each of these reaches the notice
queue ahead of any later fetch of the same core (the promotion because the
port holds back a later fetch of its victim line), so the model queues the
notice, or drops it as if the queue were full, in the step that gives the line
up. A fetch of the modelled line names a victim of another line, which does
not matter here.

A core stores once when it gains M, and once more if it upgrades E to M
silently. The other cluster stores once when it gains the line unique, and on
a silent upgrade from E. Data has two values, and a store writes the other
one. Two values are enough here: a copy that misses a write differs from the
current value in the state right after that write, where the invariants below
are checked.

Channels
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Channel
     - Carries
     - Order in the model
   * - Core fetch, prefetch and data request
     - Fetch, prefetch, ReadShared, ReadUnique, Upgrade, WriteBack with data,
       clean, flush, inval
     - One request per core and channel, so order holds trivially. The
       channels are not ordered with each other.
   * - Fetch lane
     - Fetch data, InvalidateI
     - FIFO
   * - Prefetch lane
     - SVB fill data, prefetch drop, prefetch skip
     - FIFO, not ordered with the other lanes
   * - Data lane
     - Read data with its grant, Upgrade, WriteBack and CMO
       acknowledgments, SnoopShared, SnoopInvalidate
     - FIFO
   * - Port queue toward the core
     - SVB-hit data (a claimed entry's fill included), forwarded InvalidateI
     - FIFO. Fetch data from the bank goes from the fetch lane to the L1-I
       directly, so it keeps its order against later invalidations.
   * - Victim notice
     - The line's victim notice from a fetch, a notice-only transfer or a
       promotion of the same core
     - Queued at once. A queued notice is applied, or cancelled by a fetch
       or promotion of the line from its core, in any order with the other
       steps.
   * - Promotion
     - Promotion of the line's queued prefetch
     - Applied at once when the fetch claims the entry
   * - Index update
     - Sets the L1-I bit of a line that the SVB served
     - Applied at once when the line retires, or dropped
   * - Snoop response
     - Core answers to InvalidateI and L1-D snoops
     - Delivered to the tracker at once
   * - Fabric request
     - ReadShared, ReadUnique, WriteBack, WriteClean, Evict, CleanShared,
       CleanInvalid, MakeInvalid
     - Unordered. The home serves any pending request next.
   * - Fabric response, data and snoop to the cluster
     - Completion, read data with grant, SnoopShared, SnoopUnique
     - Unordered, one message per transaction ID
   * - Cluster to home
     - Snoop responses and CompAck
     - Delivered to the home at once

Bank-side messages that are delivered at once could reorder only against
steps that wait for the same line anyway, so their delay adds states and no
behaviour. The other cluster is abstract, so its snoops and responses are also
handled at once.

A message that arrives where its receiver does not expect it stops the check
with an error, for example fill data or a skip for an SVB entry that is
neither pending, claimed nor killed, or a core answer with no tracker waiting.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - One writer in the cluster
     - At most one L1-D holds the line in E or M, and then no other L1-D holds
       it.
   * - E and M only with no instruction-side copy
     - No L1-I line and no valid SVB entry exists while any L1-D holds E or M.
   * - One writer across clusters
     - The other cluster holds no copy while this cluster holds the line E or
       M, and the reverse.
   * - Every copy is current
     - Every valid L1-D, L1-I, SVB and other-cluster copy holds the last
       written value. Each load, fetch and consumed SVB block is also checked
       when it is delivered.
   * - Directory records every copy
     - Each L1-D and SVB copy has its sharer, owner or presence bit set.
   * - Every L1-I copy is covered
     - Each L1-I copy has its core's L1-I bit or SVB bit set.
   * - Owner flag names one sharer
     - The owner flag is set only with exactly one L1-D sharer.
   * - Tag data is current without an owner
     - The L2 copy holds the last written value unless an L1-D owns the line.
   * - Outstanding work can progress
     - Every state with a request, message or entry outstanding has a protocol
       step that can fire.
   * - Claimed fetch answered by its promoted prefetch
     - A skip that reaches a claimed entry was decided before the promotion.
       The skip carries a marker for this check that the design does not
       have.

The last property is the deadlock check. New requests are always optional in
the model, so a request that can never finish is also reached in a state where
it is the only work left, and in that state no step can fire. The check uses
the same guard functions as the rules. It does not find a livelock, a cycle of
steps that never completes a request.

A clean run also has to reach each case in the list below, written as cover
properties at the end of the model. A cover that is never hit fails the run,
so a change that makes a case unreachable cannot pass unnoticed. Each cover
belongs to one scope or two and is always true in the others.

* Data scope: WriteBack from a former owner, Upgrade from a former sharer, a
  request waiting for a victim writeback, SnoopUnique meeting an unsent
  WriteBack, a WriteBack from a cluster that is no longer owner, an external
  snoop during a fabric CMO, and each of WriteClean, CleanShared,
  CleanInvalid and MakeInvalid.
* Instruction scope: a fetch claiming a pending SVB entry, a claimed entry
  killed, a late fill for a killed entry, SVB-hit data queued ahead of an
  InvalidateI, a store invalidating a valid SVB copy, a store meeting an
  in-flight prefetch, an external snoop invalidating an SVB copy, and an
  eviction back-invalidating an SVB copy.
* Notice scope: a notice waiting while a fetch of its line from its core is
  at the bank, while its line's prefetch is pending and the core can claim
  it, during an InvalidateI to its core, and during an eviction of its line,
  an InvalidateI to a core that no longer holds the line, a prefetch skipped,
  a skip that finds its entry claimed and one that finds it killed, a
  promoted prefetch filling its claimed entry, a stale L1-I bit with a
  prefetch waiting, and an L1-I copy covered by its SVB bit alone.
* Data and instruction scopes: an external snoop meeting an outstanding read.

Scopes
~~~~~~

Checked whole, the model is too large for the time limit. A run of the whole
model (in a version that still had silent L1-I evictions) was stopped after
14 million states with 2 million more queued. The model therefore runs in
three scopes, chosen by the constant ``SCOPE``. A first notice scope, which
kept the loads, upgrades and writebacks of the cores and delivered promotions
and index updates as messages of their own, was stopped after 1.8 million
states with 580,000 queued and the queue still growing.

.. list-table::
   :header-rows: 1

   * - Scope
     - Left out
   * - Data (``SCOPE_DATA``)
     - Fetches and prefetches, so L1-I and SVB stay empty.
   * - Instruction (``SCOPE_INST``)
     - CMOs, silent drops of clean L1-D lines, the other cluster's
       ReadShared and silent store (it only reads unique and writes back),
       and L1-I victims and index updates (an L1-I line leaves only through
       InvalidateI).
   * - Notice (``SCOPE_NOTICE``)
     - CMOs, silent drops of clean L1-D lines, and the loads, Upgrades and
       WriteBacks of the cores (a core's data side only issues ReadUnique
       from I). The other cluster issues nothing, so there are no external
       snoops.

Pipeline model
--------------

The pipeline model steps one bank's tag pipeline a cycle at a time, with one
set row holding the line, two MSHRs, the coherence tracker and the reserved
external-snoop tracker. An operation is chosen in A, gets its row in T1,
decides in T2 and writes the row in T3, as in *Microarchitecture*. The operations are demand fetch, ReadShared, ReadUnique,
prefetch, core WriteBack, fill, coherence completion, external SnoopUnique and
its completion. Cores, lanes and the home are as in the message model,
reduced as listed under what the models leave out.

The pipeline has these rules:

* A core request waits in A while the line has an active MSHR or tracker. An
  external snoop waits only for the coherence tracker.
* The MSHR and tracker match used in T2 sees every entry allocated up to the
  previous cycle, that of the operation one cycle ahead included. The model
  builds it from a compare in T1 against the entries as they stood at the
  start of that cycle, plus the entry allocated by the operation now in T3
  (``MATCH_AHEAD``). This gives the same match as the registered compare of
  *Microarchitecture*. A request that matches goes back to its queue and is
  replayed once the line has no active entry, which stands for the merge and
  replay of MSHR waiters.
* T2 works on the pending row of the operation in T3 when there is one,
  otherwise on the RAM row. This forwarding is the only bypass.
* An operation that allocates a tracker writes its row unchanged. The
  tracker's completion writes the new owner and clears the presence bits.
* An MSHR or tracker is released when its final row is written in T3. The
  fill sends CompAck at that write.

Arbitration may pick any ready operation in any cycle, or none while the
pipeline holds an operation (an idle cycle of an empty pipeline changes
nothing). That covers every order that the priority classes, prefetch aging
and the data slot can produce, so those are not modelled one by one.

The properties are those of the message model (the other cluster only ever
holds the line in M here), and two more: one MSHR per line, and never both
trackers active on the line. The
covers require a ReadShared deciding one cycle behind an MSHR allocation, a
prefetch and an external snoop each deciding one cycle behind a tracker
allocation, an operation deciding on a pending row that differs from the RAM
row (so the bypass is used), and all three stages busy.

No operation ever decides on the pending row of a fill. Every operation that
could follow a fill waits for its MSHR, which is released only when the fill
writes its row, so the bypass is never needed behind a fill.

Results
-------

Every run uses rumur v2025.02.02, one verifier thread, ``gcc -O2 -mcx16``, and
symmetry reduction over the cores and the data values. The sizes checked are
two cores, one line, two MSHRs, one coherence tracker, one external-snoop
tracker, one writeback buffer entry, lanes three deep in the message model
and two deep in the pipeline model, a notice queue of one entry per core, and
two data values. At this size a notice already meets a fetch, a claim, an
InvalidateI and an eviction of its line, as the covers show.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time (s)
     - Result
   * - ``msg_data``
     - 92,483
     - 313,944
     - 5
     - No error, every cover hit
   * - ``msg_inst``
     - 2,970,969
     - 12,581,942
     - 167
     - No error, every cover hit
   * - ``msg_notice``
     - 830,145
     - 4,569,952
     - 54
     - No error, every cover hit
   * - ``pipe``
     - 2,410,749
     - 10,206,339
     - 107
     - No error, every cover hit

The times come from one run of ``run.sh`` on a shared eight-core machine that
was busy with other work (load average about 35), so expect them to vary.
``msg_inst`` took 205 s in another run under the same load, so it is the run
closest to the limit. The message model's state is 511 bits and the pipeline
model's 345 bits.

The planted faults below are deliberate test bugs, each applied to a copy of
its model. Each produced its counterexample within two seconds.

.. list-table::
   :header-rows: 1

   * - Run
     - Rule undone
     - Error found
     - States
     - Directed test
   * - ``pipe_no_match_ahead``
     - T2 match of entries allocated ahead
     - One MSHR per line
     - 245
     - ``tc_same_line_back_to_back``
   * - ``pipe_no_tracker_ahead``
     - Same, for tracker allocations only
     - Core answer with no tracker waiting
     - 7,588
     - ``tc_fetch_read_same_line``
   * - ``pipe_prefetch_no_ahead``
     - Same, for prefetches only
     - Directory records every copy
     - 25,032
     - ``tc_same_line_back_to_back``
   * - ``msg_no_victim_match``
     - MSHR match of the victim line
     - Read returned stale data
     - 11,369
     - ``tc_reread_writeback_buffer``
   * - ``msg_no_home_owner_check``
     - Home ignores a WriteBack from a former owner
     - Agent read stale data
     - 4,352
     - ``tc_stale_writeback_after_snoop``
   * - ``msg_cmo_released``
     - Fabric CMO held in an MSHR (the copy holds nothing)
     - Every copy is current
     - 3,575
     - ``tc_cmo_outstanding_snoop``
   * - ``msg_cmo_holds_tracker``
     - Fabric CMO held in an MSHR (the copy keeps the tracker)
     - Outstanding work can progress
     - 7,379
     - ``tc_cmo_outstanding_snoop``
   * - ``msg_unordered_iqueue``
     - One ordered queue for SVB-hit data and InvalidateI
     - Every L1-I copy is covered
     - 33,565
     - ``tc_svb_hit_vs_invalidate``
   * - ``msg_notice_not_cancelled``
     - A fetch drops a waiting notice of its line from its core
     - Every L1-I copy is covered
     - 1,519
     - ``tc_victim_notice_vs_fetch``
   * - ``msg_notice_at_decision``
     - A notice is queued when its fetch arrives, not when it is decided
     - Every L1-I copy is covered
     - 3,260
     - ``tc_notice_meets_fetch``
   * - ``msg_promotion_unordered``
     - The notice of a promotion reaches the bank ahead of later fetches
     - Every L1-I copy is covered
     - 3,260
     - ``tc_port_promote_order``
   * - ``msg_retry_names_victim``
     - A retry of a claimed fetch names no victim (the copy names it again)
     - Every L1-I copy is covered
     - 3,831
     - ``tc_skip_claimed``
   * - ``msg_skip_frees_claim``
     - A skip of a claimed entry is handled as a drop
     - Outstanding work can progress
     - 1,463
     - ``tc_skip_claimed_entry_dropped``
   * - ``msg_promoted_skipped``
     - A promoted prefetch is never skipped
     - Claimed fetch answered by its promoted prefetch
     - 1,460
     - ``tc_skip_claimed_entry``
   * - ``msg_svb_bit_cleared``
     - The SVB bit of a line served from the SVB stays set
     - Every L1-I copy is covered
     - 796
     - ``tc_stream_all_in_l1i``

The conversion of an unsent WriteBack into an Evict by a SnoopUnique was also
removed in a copy of the data scope, which then passed (93,509 states). The
home's owner check is what keeps memory correct. The conversion is kept
because it saves a data transfer, and it needs no test of its own.

Counterexamples
---------------

Each case below is the trace that the checker printed, shortened to its
steps, and is to become a directed test at the bank or top level. Where
*Test plan* already names a test for the case, the case is added to that
test. X is the line, Y is another line of its bank, core 0 and core 1 are two
cores, and B is another cluster.

The cases of the victim notices and the skip are covered by top-level tests
written from *Interface*. ``tc_victim_notice_vs_fetch``,
``tc_notice_meets_fetch``, ``tc_skip_claimed``,
``tc_skip_claimed_entry``, ``tc_skip_claimed_entry_dropped``,
``tc_stream_all_in_l1i`` and ``tc_notice_drop_full`` are in the top-level
list, and ``tc_port_promote_order`` is a test of the core port's unit bench.

``tc_same_line_back_to_back``, miss then miss
  Core 0 and core 1 each issue a ReadShared of X, which misses. The two
  requests are issued in consecutive cycles. The first allocates an MSHR in T2
  while the second is in T1. Without the match of entries allocated ahead,
  the second also allocates an MSHR in the next cycle, and two fabric reads of
  X are outstanding. The rule that the match in T2 includes allocations made
  by operations ahead in the pipeline (DR-1 in *Design review*) closes this.

``tc_fetch_read_same_line``
  Core 1 holds X in E. Core 1 fetches X, and the fetch allocates the tracker to
  downgrade the owner. Core 0's ReadShared of X follows one cycle behind,
  misses the allocation, finds the owner in the row (which the fetch left
  unchanged), and allocates the tracker again, which in the design would be a
  second tracker on the same line. Core 1 is snooped twice, and its second
  answer finds no tracker waiting. Same rule as above. This pair is not among
  the pairs that DR-1 names.

``tc_same_line_back_to_back``, write then prefetch
  Core 1 holds X in its L1-I. Core 1's ReadUnique of X decides, allocates the
  tracker and sends InvalidateI to core 1 only. Core 0's prefetch of X follows
  one cycle behind, reads the old row, sets core 0's SVB bit and returns the
  old data. The completion grants M to core 1 and clears the presence bits,
  and core 0's SVB entry becomes valid with the old value and no presence bit,
  so the next store leaves it stale. This is the failing case of DR-1, closed by
  the same rule.

``tc_reread_writeback_buffer``
  Core 0 takes X in M and stores. X is chosen as a victim, core 0's dirty data
  moves to the writeback buffer and the tag becomes invalid. Core 1 loads X
  before the WriteBack completes. Without the victim line in the MSHR match,
  the load misses, a second MSHR sends ReadShared, the home still records the
  cluster as owner and answers from memory, and core 1 reads the old value.
  The rule that every writeback belongs to an MSHR until its completion, and
  that the match covers the victim line (SR-1), closes this.

``tc_stale_writeback_after_snoop``
  Core 1 issues ReadUnique of X. B takes X unique, stores and sends a
  WriteBack that is delayed in the mesh. The home serves core 1's ReadUnique
  first and snoops B, which answers with the data it is writing back. Core 1
  stores, X is evicted and the cluster's WriteBack is written to memory. B's
  late WriteBack then arrives. Without the owner check the home writes it to
  memory, and B's next ReadShared returns the overwritten value. The home
  rule that a WriteBack from a cluster that the home no longer records as
  owner completes without writing memory (SR-2) closes this. Here the late
  WriteBack is the other cluster's, and the rule is the same for this one.
  The checker's shortest trace for ``msg_no_home_owner_check`` is another
  form, in which the late WriteBack arrives after a MakeInvalid from this
  cluster has discarded the line.

``tc_cmo_outstanding_snoop``, late MakeInvalid
  Core 0 issues cbo.inval of X while X is not in the L2, and the bank sends
  MakeInvalid. Core 1's ReadUnique of X reaches the bank next. With the line
  held by nothing, it allocates a second MSHR, the home serves the ReadUnique
  first, and core 1 takes X in M and stores. The home then serves the
  MakeInvalid and removes the cluster as owner while core 1 still holds the
  only current copy. Holding each fabric CMO in an MSHR, which core requests
  to the line wait for (SR-3), closes this.

``tc_cmo_outstanding_snoop``, held tracker
  Core 1 holds X in E. Core 0 issues cbo.clean of X, the tracker downgrades
  core 1, and the bank sends CleanShared while keeping the tracker. B's
  ReadShared reaches the home first, and the home snoops the cluster. The
  external snoop waits for the tracker, the tracker waits for the CleanShared
  completion, and the home waits for the snoop response. Releasing the
  tracker once the local part is done, holding the fabric CMO in an MSHR, and
  answering external snoops without waiting for an MSHR (SR-3) close this.

``tc_svb_hit_vs_invalidate``, with an eviction as the write
  Core 1 fetches X into its L1-I. Core 0 prefetches X into its SVB and then
  fetches it, so the SVB hit frees the entry and the data waits in the port.
  X is evicted, and InvalidateI goes to both cores. If core 0's invalidation
  reaches the core ahead of the waiting data, core 0 acknowledges, the
  eviction completes and clears the presence bits, and the old data then
  fills core 0's L1-I with no presence bit. Any write works in place of the
  eviction. This is the failing case of DR-2, closed by the one ordered queue
  for SVB-hit data and forwarded invalidations.

``tc_victim_notice_vs_fetch``
  Core 1 fetches X, which misses, and the fill leaves X in its L1-I with the
  L1-I bit set. The L1-I gives X up as the victim of a fetch of Y, and the
  notice of X waits. Core 1 fetches X again and the bank serves it from the
  tags, which sets the bit again. If the fetch does not drop the waiting
  notice, the notice is applied after it and clears the bit while the L1-I
  holds X, with no SVB bit to cover it, so a later write sends core 1 no
  InvalidateI (run ``msg_notice_not_cancelled``).

``tc_notice_meets_fetch``
  As above, but the notice is queued only when the bank decides the fetch of
  Y that carries it. That fetch waits for Y's line while the fetch of X,
  sent later, is decided first, because a fetch can be decided ahead of an
  older fetch of its core to another line (*Interface*, Ordering). The
  notice then arrives after the fetch of X and clears its bit (run
  ``msg_notice_at_decision``). A notice is therefore split from its fetch
  and queued when the fetch reaches the bank. The test holds Y's line busy
  with an MSHR while the fetch of X follows.

``tc_port_promote_order``
  Core 1 holds X with the L1-I bit set. The fetch of Y gives X up, claims
  Y's pending SVB entry and sends a promotion that names X as its victim.
  Core 1 then fetches X, which misses the SVB and goes to the bank on the
  fetch channel. The promotion channel has no order against the fetch
  channel, so the fetch can reach the bank first and set the bit. The notice
  from the promotion then arrives with no fetch behind it to drop it, and it
  clears the bit while the L1-I holds X (run ``msg_promotion_unordered``).
  The plan did not order the two channels. The port now holds a lookup or a
  retry of a line that a waiting promotion names as its victim until the
  promotion has left (*Microarchitecture*, Core port and crossbar), and the
  shipped model queues the notice of a promotion at once for that reason.

``tc_skip_claimed``
  As above, but the promotion is delivered in order. The fetch of X drops
  the notice and sets the bit. Y's claimed entry then ends by a kill, a drop
  or a skip, and the fetch of Y is retried as demand. If the retry names X
  as its victim again, its notice reaches the bank after the fetch of X and
  clears the bit (run ``msg_retry_names_victim``). The promotion has already
  delivered the victim, so a retry names none. The test lets a skip reach
  Y's claimed entry after core 1 has fetched X again, and then writes X.

``tc_skip_claimed_entry_dropped``
  Core 1 holds X. The stream prefetches X, the L1-I gives X up, and the
  notice waits. The prefetch reaches the tags, finds the bit set and is
  answered with a skip. Core 1 then fetches X and claims the pending entry.
  If the skip frees the claimed entry, the fetch is never answered and the
  model stops in a state with work outstanding and no step to fire (run
  ``msg_skip_frees_claim``). Here the skip was decided before the claim, so
  the rule that a promoted prefetch is never skipped does not help. Only the
  rule that a skip of a claimed entry is handled as a drop closes this case.

``tc_skip_claimed_entry``
  Core 1 holds X, the L1-I gives it up, and the notice waits. The stream
  prefetches X and core 1 claims the entry, and the promotion drops the
  notice, so the bit stays set. If the promoted prefetch is skipped, the
  port handles the skip as a drop and retries the fetch as demand (run
  ``msg_promoted_skipped``, found only by the marker check). With that drop
  rule in place the case costs a second request and latency but nothing
  else. The same run without the marker check passed with 898,291 states.
  The test counts the demand retries of promoted prefetches, which must be
  zero.

``tc_stream_all_in_l1i``
  Core 0 prefetches X into its SVB, which sets its SVB bit, and fetches X
  from the SVB. If the SVB hit clears the SVB bit of the served line and the
  index update of the line is dropped, the L1-I holds X with neither bit set
  (run ``msg_svb_bit_cleared``). The test serves lines from the SVB to
  fetches that never retire, so no index update is sent for them, then writes
  each line and checks that the core holding it received its InvalidateI.

``tc_notice_drop_full``
  This case comes from the covers rather than from a fault. A dropped notice
  leaves the bit set, and the next write sends an InvalidateI to a core that
  no longer holds the line, which the core answers without data. A
  prefetch of the line by that core is then skipped, and a fetch of the line
  misses the SVB and is served by the bank.

Decisions
---------

The models make the following choices where the architecture left the
behaviour open. Where *Interface* or *Microarchitecture* states a rule, the
models follow it.

Coherence rules
~~~~~~~~~~~~~~~

* E is granted only when the requester's own L1-I and SVB are empty too, and
  every write (ReadUnique, Upgrade, flush, inval, external SnoopUnique,
  eviction) invalidates the requester's own instruction side as well, because
  a store does not update them.
* A ReadShared or ReadUnique from a core that the directory still records as
  owner means the core dropped a clean E copy silently. The bank clears the
  record and serves the request.
* An L1-D snoop to a core with no copy is answered without data. A core in a
  writeback state answers with its kept data and gives the copy up.
* A core WriteBack waits like any request while the line has an active MSHR
  or tracker. This never blocks a snoop, because the core answers the snoop
  from its kept copy, and the WriteBack is then dropped as coming from a
  former owner.
* A ReadUnique or Upgrade that finds the line shared at the fabric first gets
  the line unique with ReadUnique, and then invalidates the other copies in
  the cluster with the tracker.
* A clean victim is sent to the fabric as Evict and, like a WriteBack, is held
  by its MSHR until its completion.

Ordering
~~~~~~~~

* Channels are ordered as the table under the message model gives. The
  prefetch lane needs no order against InvalidateI, because a kill leaves the
  entry waiting for its late fill or drop.
* Read data and an active tracker on the same line never meet in the bank,
  because the home sends data only after this cluster has answered its snoop,
  and never snoops between read data and CompAck. The message model asserts
  this at every fill.
* A snoop cannot meet a line in mid-fill, because CompAck leaves only when the
  fill has written the row. In the pipeline a snoop issued after that write
  reads the filled row.

SVB
~~~

* A late fill for a killed SVB entry is dropped and the entry freed, and a
  drop for a killed entry also frees it.
* An InvalidateI that meets a claimed entry kills it and sends the waiting
  fetch to the bank as demand. A fetch that finds a killed entry goes to the
  bank as demand.
* A consumed SVB block leaves its presence bit set until an invalidation
  clears it, and the bit then covers the L1-I copy that the block became.

Victim notices and the skip
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The notice of a fetch's victim is queued when the fetch reaches the bank,
  not when the bank decides it.
* A notice-only transfer names only the victim. It drops a waiting notice
  of the same line from its core, which in the model is the same as keeping
  one notice per core and line.
* The promotion of a claimed entry reaches the notice queue ahead of any
  later fetch of its core, as the port's hold on lookups and retries
  ensures. A retry of a claimed fetch names no victim.
* A notice and an index update are tag-only operations. They wait for no
  MSHR or tracker and do nothing on a tag miss.
* A notice waiting during an InvalidateI or an eviction of its line may be
  applied at any point. The tracker has already chosen its cores, and its
  completion clears the bits anyway.
* An index update sets the bit on a tag hit even when the line has been
  invalidated and filled again since it was served. The bit is then stale,
  which is safe.
* The bank checks for a skip first, then for a miss or an L1-D owner. A
  prefetch whose entry is claimed at the port when the bank decides it
  counts as promoted.
* The rule that a promoted prefetch is never skipped is not needed for
  coherence or progress once a skip of a claimed entry is handled as a drop.
  It saves the demand retry.

CMOs
~~~~

* The tracker first collects the cluster's copies: clean downgrades the L1-D
  owner, flush and inval invalidate every copy, the requester's own L1-D
  included. The MSHR, allocated when the CMO is accepted, then talks to the
  fabric, and the tracker is released.
* Clean writes dirty data with WriteClean, waits for its completion, marks the
  line E, and then sends CleanShared. Flush writes dirty data back, waits for
  the completion, and then sends CleanInvalid. Inval discards the data and
  sends MakeInvalid. A CMO to a line that is not present goes straight to the
  fabric. The core is answered when the fabric CMO completes.
* cbo.inval discards dirty data in the cluster. The line's value then becomes
  the value in memory, and the home's MakeInvalid discards the data of any
  other cluster too.

External snoops
~~~~~~~~~~~~~~~

* SnoopShared downgrades an L1-D owner and answers with data if the cluster
  holds the line dirty. The line stays shared in the cluster.
* SnoopUnique invalidates every copy in the cluster, instruction side
  included, and answers with data if the line was dirty.
* A snoop that finds the line only in the writeback buffer is answered with
  the buffer's data, and a SnoopUnique then turns an unsent WriteBack into an
  Evict.

Fabric home
~~~~~~~~~~~

The modelled home works as below. It keeps the home rules of *Interface*.

* The home serves one request per line at a time, waits for snoop responses,
  and waits for CompAck after read data.
* A WriteBack or WriteClean from a cluster that the home no longer records as
  owner completes without writing memory.
* A read from a cluster that the home records as owner is served as if that
  cluster had dropped a clean copy.
* ReadUnique snoops the other holders with SnoopUnique, writes any dirty data
  to memory and grants E. MakeInvalid snoops with SnoopUnique and discards the
  data. CleanInvalid and MakeInvalid also remove the requester from the
  home's records.

Pipeline
~~~~~~~~

* The match in T2 covers the entry allocated by the operation one cycle ahead,
  which the model builds as a compare in T1 plus the allocation of the
  operation in T3.
* A request that matches an entry is replayed from its queue once the line has
  no active entry.
* An entry is released when its final row is written.

What the models leave out
-------------------------

Both models hold one line, so nothing is checked between different lines of a
set, such as a victim chosen under a snoop tracker (DR-3 in *Design review*)
or set/way flushes.
Both leave out poison and ECC, including the stall for a correctable tag
error, logs and the index pointer, the maintenance engine, reset and credits.
The pipeline model also leaves out the prefetch promotion, and both leave out
its effect on priority. Memory fills are
disabled, so a prefetch that misses is dropped. Arbitration priority and aging
are replaced by a free choice, so starvation is not checked. Lanes are deep
enough for the traffic of the model, and an overflow stops the check with an
error, so the stall for room in an output FIFO is not modelled.

The message model has these further limits:

* A core has its data side or its instruction side busy, never both, so a
  core's own fetch never races its own data request.
* Outside the notice scope an L1-I line leaves only through InvalidateI. SVB
  entries leave only by being consumed, killed, dropped or skipped, so LRU
  discards are not modelled.
* The scope restrictions in the table above.
* The L1-I gives the line up only as the victim of a fetch of another line,
  and that fetch is not modelled beyond its notice. A fetch of the line
  itself names no victim that the model tracks.
* The notice queue holds one notice of the line per core. Whether the queue
  is full is a free choice when the line is given up. Two notices of the line
  from one core are kept as one, and they clear the same bit.
* A waiting notice is dropped when the bank decides the fetch of its line,
  not when the fetch arrives. This adds orders in which the notice is applied
  while the fetch waits, which are safe. In the shipped model every notice
  arrives ahead of the later fetch, so no order is lost.
* The promotion is applied in the step that claims the entry, and the index
  update in the step that retires the line, or never. A late index update,
  which can only set a stale bit, is not checked by ``run.sh``, and neither
  is a promotion that arrives after its prefetch has been decided. A copy of
  the notice scope that delivers the index update as a message of its own
  passed once by hand with 3,681,987 states in 315 s, which is past the time
  limit.
* Stream accounting is not modelled: the allowance of blocks ahead, the one
  ending of each block (a skip of a killed entry ends it once, as the kill),
  pauses, the stream engine's own skip of recent fetch lines, and the
  generation of a replaced stream (TR-4 and TR-5 in *Design review*). A skip
  here only frees the SVB entry.
* The modelled home always grants E for a ReadUnique and writes snoop data to
  memory first. The dirty grant (M) that *Interface* also allows is not
  covered.
* Requests that wait for a busy line stay in their channel instead of joining
  an MSHR waiter list. The free order in which waiting requests are then
  served covers the replay order of the waiter list.

The pipeline model has these further limits:

* Upgrade, CMOs, victim eviction and the writeback buffer.
* SnoopShared, ReadShared at the fabric and the fabric S state. The other
  cluster only reads unique and keeps the line until this cluster reads it
  back, so the cluster holds the line I, E or M.
* Silent drops of L1-D lines, SVB claims, and the port queue of DR-2. A core
  has one request outstanding at a time.
* The data array, whose value is carried in the row.
