=========
Registers
=========

The register block ``pb_regs`` is how you configure, maintain and observe Phobos-L2 from
software. It sits on a 32-bit APB slave port with a 12-bit byte address. It holds the per-core
enables, way masks and log shares, starts maintenance commands, counts core, bank and fabric
interface events, and records errors. It also drives the level interrupt ``o_irq``. The same map
serves the full build (8 banks of 512 sets) and the reduced build (2 banks of 256 sets). Software
reads ``GEOMETRY`` to size itself.

The register offsets and fields below come from one table, ``sw/regs_table.py``. The generator
``sw/gen_regs.py`` writes the C header ``sw/pb_l2_regs.h``, the RTL constant package
``pb_regs_map_pkg`` and the tables of this guide from it. ``python3 sw/gen_regs.py --check`` fails
if any of them differs from the table.

Bus access
----------

Every register is 32 bits wide and word aligned. Every access takes three cycles in the APB access
phase, so ``PREADY`` is low in the first two and high in the third. The block reads a register at
the end of the first access cycle, and a write takes effect at the end of the second. The port is
served from the first cycle after reset, including during the tag initialization walk.

An access is answered with ``PSLVERR`` in these cases:

- The address is unaligned or is not in the map.
- A write to ``MAINT_CMD`` is refused (see Maintenance commands).

Offsets of a counter block past its last event are not in the map. An unmapped read returns zero,
and an unmapped or refused write changes nothing. ``PRDATA`` is zero for every write. Writes to
read-only registers and to reserved bits are ignored without an error, and reserved bits read as
zero.

Register map
------------

.. include:: registers_map.rst

Using the block
---------------

After reset
~~~~~~~~~~~

The block comes out of reset with streaming, logging and memory fills off, every way mask set to
all ones, empty log shares and no log ways. The maintenance engine then walks the tags to
initialize them. You can read and write registers during the walk, but a maintenance command is
refused until ``MAINT_STATUS.INIT_DONE`` reads 1.

Bring-up
~~~~~~~~

A typical bring-up runs in this order:

1. Poll ``MAINT_STATUS`` until ``INIT_DONE`` is 1.
2. Write each core's ``WAY_MASK`` if the cores are to allocate in different ways.
3. Grow the logs to the number of log ways you want, one ``GROW_LOG`` command at a time. Wait for
   ``DONE`` after each and check that ``ERROR`` is 0. ``LOG_STATUS.WAYS`` then shows the new count.
4. Write each core's ``LOG_SHARE``. Each way holds ``NUM_BANKS × SETS_PER_BANK`` log lines, which
   is 4,096 lines in the full build and 512 in the reduced build.
5. Set ``CTRL.LOG_EN`` and ``CTRL.STREAM_EN`` for the cores that should log and stream. Set
   ``CTRL.MEM_FILL_EN`` if prefetch misses may fetch lines from memory rather than from the L2 only.

Maintenance commands
~~~~~~~~~~~~~~~~~~~~

A write to ``MAINT_CMD`` starts a command when the engine is idle. The write is refused with
``PSLVERR`` and no command starts in any of these cases:

- ``MAINT_STATUS.BUSY`` is 1 or ``MAINT_STATUS.INIT_DONE`` is 0.
- ``OP`` is not one of the four operations.
- ``BANK`` is not below the number of banks, or ``SET`` is not below the number of sets.
- ``OP`` is ``GROW_LOG`` with two log ways, or ``SHRINK_LOG`` with none.

The arguments ``BANK``, ``SET`` and ``WAY`` matter for ``FLUSH_SET_WAY`` only, but they are range
checked for every operation, so write them as zero for the others. An accepted write clears
``DONE`` and ``ERROR``, and ``BUSY`` reads 1 from the third access cycle of that write until the
engine has finished. When the engine finishes it sets ``DONE``, and it also sets ``ERROR`` if the
command failed. Both stay set until you write 1 to them or the next command is accepted.
``MAINT_CMD`` reads back the last accepted command.

``FLUSH_ALL`` and ``FLUSH_SET_WAY`` write back modified lines, take every L1 and SVB copy of the
flushed lines back, and leave the flushed entries invalid. The log ways hold no cached lines, so a
flush leaves the log lines in place and readable, and ``FLUSH_SET_WAY`` on a log way has no
effect. A command that flushes lines (``FLUSH_ALL``, ``FLUSH_SET_WAY`` and ``GROW_LOG``) finishes
only after the fabric has completed every WriteBack and Evict that the command sent or that the
block held when the command was accepted. When ``DONE`` reads 1, neither the flushed lines nor a
write-back from before the command is left in the block, and you can remove its power. A
write-back that starts during the command's walk can delay ``DONE`` as well, but none that starts
after the walk has ended.
The completion is seen only in ``MAINT_STATUS``, and a read of it in any cycle after the accepted
write returns ``BUSY`` or ``DONE``. ``o_irq`` carries the error log alone.

Resizing the logs
~~~~~~~~~~~~~~~~~

You can resize the logs while traffic runs. To add a log way, write ``GROW_LOG`` and wait for
``DONE``. During the command ``LOG_STATUS.PENDING`` is 1. The new way is taken out of allocation,
flushed in every set and then turned into a log way, and ``LOG_STATUS.WAYS`` goes up by one when
the command ends. You can then widen the log shares into the new capacity.

To remove a log way, first stop logging (``CTRL.LOG_EN``) for every core whose share ends beyond
the smaller capacity, or move its share below it. Then write ``SHRINK_LOG`` and wait for ``DONE``.
The way returns to normal use at once, and stale index pointers into it are caught by the stream
engine. Reprogram the shares and enable logging again after the command has finished. A core that
still logs into a share beyond the capacity is stopped by the configuration check below.

Configuration checks
~~~~~~~~~~~~~~~~~~~~

A log share fits when ``LINES`` is not zero and ``BASE + LINES`` is at most
``LOG_STATUS.WAYS × NUM_BANKS × SETS_PER_BANK``. ``CFG_STATUS.LOG_SHARE_BAD`` shows the result for
every core. If a core's ``LOG_EN`` is set and its share does not fit, the block stops that core's
logging and reports ``LOG_SHARE`` once in the error log. The report is made when the condition
starts, which can be a write to ``CTRL`` or ``LOG_SHARE`` or a shrink of the logs, and it is made
again only after the condition has ended and started anew. ``CTRL.LOG_EN`` keeps reading the value
you wrote. The core's retire reports are then ignored, as with ``LOG_EN`` clear.

A way mask that leaves no way outside the log ways is reported once as ``WAY_MASK`` when that
condition starts (a write of ``WAY_MASK`` or a ``GROW_LOG``), and ``CFG_STATUS.WAY_MASK_EMPTY``
shows it. It is reported again only after the condition has ended and started anew. That core's
misses then allocate in every way that is not a log way, and they report nothing.

Reading the counters
~~~~~~~~~~~~~~~~~~~~

Each core, each bank and the fabric interface has one 32-bit counter per event, listed in the
event tables above. A counter adds one for every cycle in which its event is signalled, and it
wraps from 0xFFFFFFFF to zero. At 450 MHz a counter that counts every cycle wraps after about 9.5
seconds, so read the counters more often than that and take differences modulo 2\ :sup:`32`. Each
read samples one counter, and reads of several counters are not a single snapshot.

``FABRIC_COUNT`` event ``WB_LINES`` is a level rather than an event. It adds the number of
writeback buffer lines in use (0 to 32) every cycle, so its difference between two reads divided by
the cycles between them is the mean occupancy of the buffer. It can wrap after about 0.3 seconds,
so read it at least that often.

``CORE_COUNT`` event ``POINTER_LOST`` counts index pointers of demand fetches that started no
stream. A pointer is lost when a second fetch pointer finds the stream engine's hold register
taken, or when every stream of the core is still in its share lookup. Two losses in one cycle are
counted in consecutive cycles. A stream that the lookup ends at once is not a loss, and
``STREAM_END_RANGE`` counts it.

Writing 1 to ``CTRL.COUNT_CLEAR`` clears every event counter and ``ERR_COUNT`` at the end of the
second access cycle of that write. Events signalled from that cycle on are counted, and earlier
ones are cleared. An event signalled in one cycle shows in a read whose first access cycle is two
or more cycles later. The counter blocks of banks that the build does not have (banks 2 to 7 in
the reduced build) decode normally and read zero.

Reading the error log
~~~~~~~~~~~~~~~~~~~~~

Errors come from every bank, from the fabric interface and from the configuration checks. The
core ports report no error of their own, because a snoop answer that matches no snoop is caught
by the bank's trackers and reported by the bank. When several sources report in the
same cycle, the one with the highest priority is recorded and all of them are counted.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Priority
     - Source
   * - Highest
     - Banks 0 to ``NUM_BANKS`` - 1, in bank order
   * -
     - The fabric interface
   * -
     - Log share check of cores 0 to 3
   * - Lowest
     - Way mask check of cores 0 to 3

Every report adds one to ``ERR_COUNT``, which stops at 0xFFFFFFFF, and sets the bit of its kind in
``ERR_IRQ_STATUS``. If ``ERR_STATUS.VALID`` is 0, the report with the highest priority in that
cycle is recorded in ``ERR_INFO``, ``ERR_ADDR_LO`` and ``ERR_ADDR_HI``, and ``VALID`` is set. Every
report that is counted but not recorded sets ``ERR_STATUS.OVERFLOW``. A report from the
configuration checks records the core and leaves bank, set, way and address zero. The other
sources record the fields they report. A tag error records the way of the entry in error, and
the lowest such way when several entries of the row are in error.

To read the log, read ``ERR_STATUS`` and, if ``VALID`` is 1, the three record registers. Then write
1 to ``VALID`` to release the record. The record registers read zero while ``VALID`` is 0. A
report that arrives in the cycle of the release is recorded. Write 1 to ``OVERFLOW`` to clear it.

``o_irq`` is high while any bit is set in both ``ERR_IRQ_STATUS`` and ``ERR_IRQ_ENABLE``. Every
enable is 0 after reset. Clear a status bit by writing 1 to it. If a report of the same kind
arrives in the cycle of the clear, the bit stays set. A report reaches the error registers and
``o_irq`` two cycles after the cycle in which its source signals it.

Block ports
-----------

The top level instantiates ``pb_regs`` with these ports. ``NUM_TOP_ERR`` is 1, the fabric
interface.

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Port
     - Direction
     - Use
   * - ``i_clk``, ``i_rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``i_rst_pin_n``
     - in
     - The block's reset pin, which only turns off the checks of the APB inputs
   * - ``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr[11:0]``, ``i_pwdata[31:0]``
     - in
     - APB request
   * - ``o_prdata[31:0]``, ``o_pready``, ``o_pslverr``
     - out
     - APB response
   * - ``o_cfg``
     - out
     - Configuration for the banks and the streaming units (``pb_cfg_t``)
   * - ``o_maint_cmd_valid``, ``o_maint_cmd``
     - out
     - Maintenance command (``pb_maint_cmd_t``), a one-cycle pulse
   * - ``i_maint_status``
     - in
     - Maintenance engine state (``pb_maint_status_t``)
   * - ``i_core_events[NUM_CORES]``, ``i_bank_events[NUM_BANKS]``
     - in
     - Event pulses (``pb_core_events_t``, ``pb_bank_events_t``)
   * - ``i_fabric_events``
     - in
     - Event pulses and writeback buffer level of the fabric interface
       (``pb_fabric_events_t``)
   * - ``i_bank_err_valid[NUM_BANKS]``, ``i_bank_err[NUM_BANKS]``
     - in
     - Error reports of the banks (``pb_err_rec_t``)
   * - ``i_top_err_valid[NUM_TOP_ERR]``, ``i_top_err[NUM_TOP_ERR]``
     - in
     - Error reports of the top-level sources
   * - ``o_irq``
     - out
     - Error interrupt, level

``o_cfg`` shows a register write in the cycle after the access completes. Its ``log_ways`` and
``log_pending`` fields pass ``i_maint_status`` straight through, and its ``log_en`` bits follow a
change of the log ways one cycle later. ``o_maint_cmd_valid`` is high in the third access cycle of
the accepted write.

The engine must show ``busy``, ``done`` or ``error`` some cycles after a command pulse, hold
``busy`` until the command ends, and pulse ``done`` (with ``error`` if it failed) for one cycle at
the end. ``BUSY`` reads 1 from the accepted write until that ``done`` or ``error`` pulse, whether or
not the engine showed ``busy``, so a second command cannot slip in before the engine has reacted and
no read falls between ``BUSY`` and ``DONE``. An ``error`` pulse sets ``DONE`` as well as ``ERROR``.

Verification
------------

The testbench ``dv/regs/tb_pb_regs.sv`` runs once for each build (``dv/regs/tests.txt``) in both
simulators of ``make test``. It keeps its own model of this guide and checks these against it:

- The reset value of every word in the map, read during the initialization walk and again after a
  reset in the middle of an access with events running, with a read in the first cycle after
  each reset.
- ``PSLVERR`` and zero data on unmapped and unaligned addresses.
- Writes to read-only registers, and read-back of random writes to every writable register.
- Three access cycles for every access, and zero ``PRDATA`` on writes.
- Maintenance commands and their refusals (busy, before the engine reacts, before ``INIT_DONE``,
  unknown operations, ranges and log way limits), the command pulses, ``DONE`` and ``ERROR``.
- A read of ``MAINT_STATUS`` in every cycle from the end of the accepted write until after
  ``DONE``, for commands that end after one or two busy cycles, end without showing busy, or fail.
- Every event counter under random pulses and with every event in every cycle, and a clear while
  events run, to the exact cycle. The writeback buffer level is driven with random values and
  with the full buffer.
- Error capture with simultaneous sources and in consecutive cycles, priority, overflow, release,
  the interrupt status and enable, and ``o_irq``.
- Both configuration checks, including a share that ends exactly at the capacity, a shrink that
  stops several cores at once, and one report per start of a condition.
- Way masks that name only log ways, a ``GROW_LOG`` that starts the condition for the masks of the
  way it adds, and a ``SHRINK_LOG`` or a mask write that ends it.

The saturation of ``ERR_COUNT`` and the wrap of the event counters are not exercised, because they
need 2\ :sup:`32` events.
