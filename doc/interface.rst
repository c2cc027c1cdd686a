Interface specification
=======================

Kellyville-SMT (``kv_engine``) sits between a front end that decodes
RV64IMFD instructions into micro-ops and the execution units, the LSU and
the caches. It renames the micro-ops of up to four threads, issues them on
nine ports, takes their results back on ten writeback buses and commits
them in order per thread. This document specifies everything that is seen
at its ports and registers.

All ports are synchronous to ``clk`` and sampled on its rising edge. The
struct types below are packed and declared in ``kv_pkg``, first field in the
most significant bits. Sizes are those of the product configuration. The
place-and-route configuration has two threads, 160 integer and 128 FP
physical registers, a 128-entry reorder buffer, 16 checkpoints, and 32 load
and 24 store ids.

Clock and reset
---------------

The engine has one clock and one synchronous, active-low reset
(``rst_n``). While ``rst_n`` is low:

- ``fe_take`` is zero for every thread, so no micro-op is accepted;
- every ``iss[p].valid``, ``kill[t].valid``, ``cm[i].valid``,
  ``st_release[i].valid``, ``trap[t].valid`` and ``fe_redirect[t].valid``
  is low;
- ``pready`` is low, so no APB transfer completes;
- writeback, status and LSU inputs are ignored.

Reset returns every control state to its reset value: each thread's
architectural register a of either class maps to physical register
32 x t + a, every reorder buffer queue is empty, the mode is one thread,
the policy is round robin and every register of the register map takes its
reset value. Register file contents are not reset, so a program must write
a register before reading it (the test programs zero every register first).

The first cycle after ``rst_n`` rises is a normal cycle for every port: the
engine can accept micro-ops, including micro-ops with destination
registers, and decodes an APB transfer in it, also one set up in reset
(see `Transfer timing`_).

Every output leaves the engine from a register, with at most the reset mask
behind it. There are two exceptions. ``fe_take`` answers the offer of its
own cycle, and ``iss[p].valid`` is also cleared by the kill of its own cycle
(see `Kill`_).

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``clk``
     - in
     - logic
     - core clock, 360 MHz target
   * - ``rst_n``
     - in
     - logic
     - synchronous reset, active low
   * - ``fe_uop[t][s]``
     - in
     - ``uop_t`` [4][6]
     - micro-ops offered by thread t, program order from slot 0
   * - ``fe_count[t]``
     - in
     - [4][3]
     - number of valid slots offered, 0 to 6
   * - ``fe_take[t]``
     - out
     - [4][3]
     - number of slots taken this cycle, from slot 0
   * - ``fe_redirect[t]``
     - out
     - ``redirect_t`` [4]
     - restart thread t's fetch
   * - ``iss[p]``
     - out
     - ``issue_t`` [9]
     - issue ports 0 to 8
   * - ``wb[b]``
     - in
     - ``wb_t`` [10]
     - writeback buses
   * - ``ld_status[l]``
     - in
     - ``ld_status_t`` [2]
     - status of the load issued on port 4 + l
   * - ``st_done``
     - in
     - ``st_done_t``
     - completion of the store issued on port 6
   * - ``order_viol``
     - in
     - ``order_viol_t``
     - memory-order violation of a load
   * - ``st_drained[t]``
     - in
     - [4][2]
     - number of thread t's released stores written to memory this cycle
   * - ``miss_pending[t]``
     - in
     - [4]
     - thread t has a load miss outstanding in the LSU
   * - ``kill[t]``
     - out
     - ``kill_t`` [4]
     - kill broadcast
   * - ``cm[i]``
     - out
     - ``commit_t`` [6]
     - micro-ops committed in the previous cycle
   * - ``st_release[i]``
     - out
     - ``st_release_t`` [2]
     - committed stores released to the LSU
   * - ``trap[t]``
     - out
     - ``trap_t`` [4]
     - trap record
   * - ``trap_vector[t]``
     - in
     - [4][64]
     - trap handler address of thread t
   * - ``irq[t]``
     - in
     - [4]
     - interrupt request of thread t, level
   * - ``psel`` ... ``pslverr``
     - 
     - 
     - APB slave, see `Register map`_

Port timing
-----------

The flops of the outside units share the engine's clock tree, so every
time below is counted from the rising edge of ``clk`` at the flops, in a
cycle of 2,778 ps. An input must carry its new value by its latest arrival
and keep its old value until its earliest change. The engine meets the
same two times on its outputs, each driving a 2 fF load. Synthesis
and layout keep 100 ps of clock uncertainty on top of these times, for
setup and hold alike.

.. list-table:: Port budgets (ps after the rising edge)
   :header-rows: 1

   * - ports
     - dir
     - latest arrival
     - earliest change
   * - ``wb[b]``
     - in
     - 1,700
     - 50
   * - ``rst_n``, ``fe_uop``, ``fe_count`` and every other input
     - in
     - 500
     - 50
   * - every output
     - out
     - 2,078 (700 before the next edge)
     - 50

The writeback buses arrive late because they carry results computed in
the same cycle. Two paths cross the engine within a cycle (see `Clock and
reset`_): ``fe_take`` answers the offer on ``fe_uop`` and ``fe_count``,
and ``rst_n`` masks the output valids and the APB response. Both must fit
in the 1,578 ps between an input's latest arrival and an output's.

Front end
---------

Micro-op format
~~~~~~~~~~~~~~~

.. list-table:: ``uop_t`` (168 bits)
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``pc``
     - 64
     - address of the instruction
   * - ``fe_tag``
     - 16
     - front-end tag, returned unchanged on ports 0 to 3
   * - ``uclass``
     - 4
     - ``uclass_e``, see below
   * - ``func``
     - 16
     - function code for the execution unit, not interpreted by the engine
   * - ``imm``
     - 32
     - immediate for the execution unit, not interpreted by the engine
   * - ``src1``, ``src2``, ``src3``
     - 7 each
     - ``{valid, rclass, areg[4:0]}``: sources, rclass 0 integer, 1 FP
   * - ``dst``
     - 7
     - ``{valid, rclass, areg[4:0]}``: destination
   * - ``needs_ckpt``
     - 1
     - conditional branch or JALR, ends the thread's rename group
   * - ``exc_valid``
     - 1
     - the front end found an exception (fetch fault, illegal
       instruction, ECALL, EBREAK)
   * - ``exc_cause``
     - 6
     - its cause code

.. list-table:: Micro-op classes
   :header-rows: 1

   * - ``uclass``
     - value
     - ports
     - result
   * - ``UC_ALU``
     - 0
     - 0, 1, 2, 3
     - 1 cycle
   * - ``UC_BR``
     - 1
     - 0, 2
     - 1 cycle, with a resolution
   * - ``UC_MUL``
     - 2
     - 1
     - 3 cycles
   * - ``UC_DIV``
     - 3
     - 3
     - late integer bus
   * - ``UC_I2F``
     - 4
     - 1
     - 4 cycles (integer to FP moves and conversions)
   * - ``UC_LOAD``
     - 5
     - 4, 5
     - 4 cycles on a hit, late bus on a miss
   * - ``UC_STORE``
     - 6
     - 6
     - store completion
   * - ``UC_FP``
     - 7
     - 7, 8 (7 with three sources)
     - 4 cycles (FP arithmetic, compares, FP to integer moves)
   * - ``UC_FDIV``
     - 8
     - 8
     - late FP bus
   * - ``UC_NONE``
     - 9
     - none
     - done at dispatch (fences and similar)

Sources are read as follows: ``src1`` and ``src2`` are the operands of
every class, ``src3`` is the third operand of a three-source FP micro-op.
A load uses ``src1`` as its base. A store uses ``src1`` as its base and
``src2`` as its data, of either class. An integer x0 source reads as zero
and an integer x0 destination writes nothing. A micro-op with
``exc_valid`` set, or of class ``UC_NONE``, is not executed and takes no
physical register, queue entry, load or store id or checkpoint: it is
completed at dispatch and, if it has an exception, faults when it reaches
the head of its thread.

Offer and take
~~~~~~~~~~~~~~

In every cycle the front end offers ``fe_count[t]`` micro-ops of thread t
in ``fe_uop[t][0]`` onward, oldest first. The engine answers in the same
cycle with ``fe_take[t]``, and the micro-ops in slots 0 to
``fe_take[t]`` - 1 are accepted. The front end must not make its offer
depend on ``fe_take`` of the same cycle. Slots at or above ``fe_count[t]``
are ignored.

The engine takes from at most two threads a cycle and at most six micro-ops
in all. ICOUNT ranks the threads by their micro-ops in rename and dispatch
or holding an issue queue entry, fewest first, ties in round robin order.
Under ICOUNT with miss gating, a thread with ``miss_pending`` high goes
behind every other thread and takes only the slots and thread places they
leave. A thread whose first offered micro-op does not fit its own share
of the reorder buffer, load or store ids, or its caps, takes no place, so
the two places go to threads that can use them. A thread in the cycle
after its restore cycle is exempt and goes first. A thread's take ends at
its first micro-op with ``needs_ckpt``. It
takes nothing from a thread that is not active in the current mode, from a
thread in the cycle it is redirected, and from any thread while a mode
change drains the engine.

Redirect
~~~~~~~~

``fe_redirect[t]`` is valid for one cycle, the restore cycle, together with
``kill[t]``. The front end must restart thread t at ``pc`` and offer the
correct path from the next cycle, when the engine gives the thread first
place.

.. list-table:: ``redirect_t``
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``valid``
     - 1
     -
   * - ``cause``
     - 2
     - 0 mispredict, 1 trap, 2 refetch after a memory-order violation,
       3 interrupt
   * - ``pc``
     - 64
     - where fetch restarts

Issue ports
-----------

A micro-op selected in cycle S drives its issue port in cycle S+2 for
exactly one cycle. ``iss[p].valid`` alone qualifies the port. When its port
is free, a dependent issues in D+1 after an ALU or branch micro-op issued in
D, in D+3 after a multiply, in D+4 after an integer-to-FP move, an FP
micro-op or a load that hits, and in X+4 after a late-bus result in cycle
X.

.. list-table:: Issue ports
   :header-rows: 1

   * - port
     - work
     - result on
   * - 0
     - ALU, branch
     - bus 0, same cycle
   * - 1
     - ALU; multiply; integer to FP
     - bus 1: same cycle; 2 cycles later; 3 cycles later
   * - 2
     - ALU, branch
     - bus 2, same cycle
   * - 3
     - ALU; divide
     - bus 3, same cycle; late integer bus
   * - 4, 5
     - load
     - status 2 cycles later, data on bus 4 or 5 3 cycles later
   * - 6
     - store address and data
     - store completion
   * - 7
     - FP, FP to integer, three-source FP
     - bus 6, 3 cycles later
   * - 8
     - FP, FP to integer; FP divide
     - bus 7, 3 cycles later; late FP bus

.. list-table:: ``issue_t`` (367 bits)
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``valid``
     - 1
     -
   * - ``tid``
     - 2
     - thread
   * - ``rob``
     - 9
     - reorder buffer id, index and wrap bit
   * - ``uclass``, ``func``, ``imm``
     - 4, 16, 32
     - from the micro-op
   * - ``pc``, ``fe_tag``
     - 64, 16
     - from the micro-op on ports 0 to 3, zero on the others
   * - ``dst_valid``, ``dst_class``, ``dst_tag``
     - 1, 1, 9
     - physical destination, to be returned on the writeback bus
   * - ``ckpt_valid``, ``ckpt``
     - 1, 5
     - checkpoint of a branch with ``needs_ckpt``, to be returned with its
       resolution
   * - ``lq_id``, ``sq_id``
     - 7, 7
     - load id (loads) and store id (stores), index and wrap bit
   * - ``opnd_a``, ``opnd_b``, ``opnd_c``
     - 64 each
     - values of ``src1``, ``src2``, ``src3``; zero for an absent source

A result's latency on ports 0 to 3 and 7 to 8 is fixed by its class. The
engine never issues two micro-ops on one port whose results are due on the
port's bus in the same cycle. An execution unit must return every result on
its bus in exactly the cycle given above, except divides, FP divides and
load misses, which return on the late bus of the destination's class. The
integer divider and the FP divider each hold one micro-op at a time, and
the engine issues the next divide of a class only after the previous one
has returned on the late bus or been killed.

Load ids and store ids are handed out in program order per thread. Load id
and store id spaces are split by mode like the reorder buffer (64 and 48
ids in one, two or four equal queues).

Writeback buses
---------------

.. list-table:: Buses
   :header-rows: 1

   * - bus
     - source
     - classes written
   * - 0 to 3
     - ports 0 to 3
     - integer (bus 1 also FP for integer to FP)
   * - 4, 5
     - load hits of ports 4 and 5
     - integer or FP
   * - 6, 7
     - ports 7 and 8
     - FP or integer (compares, FP to integer moves)
   * - 8
     - late integer: divides, integer load fills
     - integer
   * - 9
     - late FP: FP divides, FP load fills
     - FP

.. list-table:: ``wb_t``
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``valid``
     - 1
     - the bus carries a completion
   * - ``tid``, ``rob``
     - 2, 9
     - the micro-op, from its issue
   * - ``dst_valid``, ``dst_class``, ``dst_tag``
     - 1, 1, 9
     - as issued; the engine writes ``data`` to that register
   * - ``data``
     - 64
     - result
   * - ``exc_valid``, ``exc_cause``, ``exc_tval``
     - 1, 6, 64
     - an exception, taken when the micro-op reaches the head
   * - ``br_valid``
     - 1
     - a branch resolution (buses 0 and 2 only)
   * - ``br_mispredict``, ``br_target``
     - 1, 64
     - the front end's prediction was wrong, and the correct next PC
   * - ``ckpt_valid``, ``ckpt``
     - 1, 5
     - as issued

A result on a bus in cycle X is written to the register file at the end of
X+1 and is forwarded to micro-ops reading their operands in X and X+1. The
bus of each operand in X is picked from the wakeups of X-2, so a result
must be on exactly the bus and in exactly the cycle its port's latency
gives. Every issued
micro-op other than a store completes exactly once, on one bus, unless it
is killed first. A branch without ``needs_ckpt`` (JAL) must resolve with
``br_mispredict`` clear.

Loads
~~~~~

A load driven on port 4 + l in cycle D gets its status on
``ld_status[l]`` in D+2, naming its ``tid`` and ``rob``:

.. list-table::
   :header-rows: 1

   * - status
     - value
     - what follows
   * - ``LD_HIT``
     - 0
     - data (or an exception) on bus 4 + l in D+3
   * - ``LD_MISS``
     - 1
     - data on the late bus of the destination's class, any later cycle
   * - ``LD_BANK``
     - 2
     - nothing: the engine issues the load again later

The engine wakes a load's dependents on the assumption of a hit and
replays them on a miss or bank conflict. A replayed micro-op is issued
again, so an execution unit may see a micro-op more than once. Only the
last issue of it completes. ``miss_pending[t]`` must be high while thread t
has a miss outstanding; it is used only by the gating policy.

Stores
~~~~~~

A store driven on port 6 in cycle D completes on ``st_done`` in any cycle
from D onward, at most one a cycle, with any exception. The engine
releases committed stores on ``st_release`` (at most two a cycle, in
program order per thread, naming ``tid``, ``rob`` and ``sq_id``). The LSU
writes them to memory in order per thread and reports each on
``st_drained[t]``, which frees the store id. A released store is never
killed.

Memory-order violations
~~~~~~~~~~~~~~~~~~~~~~~

When a load has read memory before an older store of its thread to the
same bytes, the LSU reports the load on ``order_viol`` (``tid``, ``rob``)
no later than the cycle in which it reports that store on ``st_done``. The
engine then refetches the load from its PC when it reaches the head.

Kill
----

``kill[t]`` is valid for one cycle, the restore cycle. With ``all`` clear
it kills every micro-op of thread t younger than ``rob`` (the mispredicted
branch itself lives). With ``all`` set it kills every micro-op of thread t
that is not committed, and ``rob`` names the oldest of them, the recovery
point (the faulting micro-op, the load that is refetched, or the head
micro-op that takes the interrupt). Everything of thread t reported on
``cm`` or ``st_release`` in the kill cycle is older than ``rob``. Several
threads can be killed in one cycle.

.. list-table:: ``kill_t``
   :header-rows: 1

   * - field
     - bits
   * - ``valid``
     - 1
   * - ``all``
     - 1
   * - ``rob``
     - 9

A reorder buffer id is an 8-bit index and a wrap bit above it. The
reorder buffer is split by mode into one queue of 256, two of 128 or four
of 64 entries, and thread t's queue starts at index t times the queue
size. A thread's ids count up through its queue, and the wrap bit flips
each time they pass its end. Ages within a thread compare by id: when the
wrap bits are equal the larger index is younger, otherwise the smaller
index is younger. Load and store ids are built the same way over their own
spaces.

The rules for units outside the engine:

- From the kill cycle on, a unit drops every killed micro-op it holds and
  returns nothing for it: no writeback, status, completion, fill or
  violation report.
- Released stores are exempt. A store released on ``st_release`` in or
  before the kill cycle is committed and must be written to memory and
  reported on ``st_drained``, whatever its id compares as.
- In the kill cycle itself the engine ignores every writeback, status,
  completion and resolution that falls in the killed range, because it may
  have left the unit before the kill. Any such input in a later cycle is a
  protocol error.
- The engine drives no killed micro-op on an issue port in the kill cycle
  or later.

Commit
------

The reorder buffer commits up to six micro-ops a cycle, from at most two
threads. ``cm[i]`` reports them in the following cycle, packed from slot 0,
each thread's micro-ops in program order, and ``st_release`` releases the
committed stores among them in that same cycle.

.. list-table:: ``commit_t``
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``valid``, ``tid``, ``rob``, ``pc``
     - 1, 2, 9, 64
     -
   * - ``dst_valid``, ``dst_class``, ``dst_areg``, ``dst_tag``
     - 1, 1, 5, 9
     - architectural and physical destination; the committed value is the
       last one written to ``dst_tag``
   * - ``is_load``, ``is_store``
     - 1, 1
     -
   * - ``lq_id``, ``sq_id``
     - 7, 7
     -

A thread's commit in a cycle stops at its first micro-op that is not
complete, at a micro-op with an exception or a memory-order violation
(older micro-ops still commit in that cycle), after a branch that
mispredicted, and after the second store of the cycle, counted over both
threads because there are two release ports. A thread commits nothing in its
restore cycle or in the cycle in which it takes an interrupt. Because the
report lags the commit by a cycle, ``cm`` and ``st_release`` can carry
micro-ops of a thread in that thread's kill cycle. They are committed, are
older than ``kill[t].rob`` and are not killed. Nothing of the thread is
reported in the cycle after its kill cycle.

Traps and interrupts
--------------------

A micro-op with an exception traps when it is the oldest in its thread.
An exception that comes on a writeback bus in cycle X can trap at the head
from X+2. In the following cycle the engine kills the whole thread,
redirects it to ``trap_vector[t]`` and presents ``trap[t]`` for one cycle.
The redirect in cycle K carries ``trap_vector[t]`` of cycle K-1. A
micro-op with a front-end exception, taken in cycle c, can trap at the head
from c+4. A load reported on ``order_viol`` in cycle X is refetched as an
exception that came on a bus in X would trap.
When ``cm`` reports the last older micro-op of the thread in cycle C, the
faulting micro-op is oldest from C, and the trap record, kill and redirect
come in C+1. A restore of the thread for a younger mispredicted branch
holds the trap back by one cycle when it falls in C, and by one more for
each restore of the thread in the cycles right after. An interrupt
request on ``irq[t]`` is taken when thread t has a micro-op at its head and
no exception is pending there. The engine samples ``irq[t]`` into a
register at the end of each cycle. A request is taken in cycle C when
``irq[t]`` is high in C-1 and in C and the head can take it in C, and the
kill, redirect and trap record come in C+1. The head micro-op is not
committed, and the trap record names its PC. A request held for one cycle
only is never taken. The thread commits nothing in a cycle C whose head
can take an interrupt while ``irq[t]`` was high in C-1, so a request that
falls in C costs the thread that cycle's commit and raises no trap. A
requester holds ``irq[t]`` high until a trap record with ``is_irq`` shows
the interrupt.

.. list-table:: ``trap_t``
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``valid``
     - 1
     -
   * - ``is_irq``
     - 1
     - interrupt, else exception
   * - ``cause``
     - 6
     - the exception's cause; zero for an interrupt
   * - ``pc``
     - 64
     - PC of the faulting or interrupted micro-op
   * - ``tval``
     - 64
     - the exception's value

A memory-order violation redirects the thread to the load's PC with cause
refetch and presents no trap record.

An exception found by the front end reports this ``tval``:

.. list-table::
   :header-rows: 1

   * - exception
     - ``tval``
   * - fetch fault (instruction access fault, page fault, misaligned)
     - the micro-op's ``pc``
   * - EBREAK
     - the micro-op's ``pc``
   * - illegal instruction
     - zero, because the instruction bits do not cross the micro-op boundary
   * - ECALL
     - zero

An exception reported on a writeback bus, store completion or load status
keeps the ``tval`` that came with it.

Recovery timing
---------------

For a branch that resolves mispredicted on bus 0 or 2 in cycle R:

.. list-table::
   :header-rows: 1

   * - cycle
     - seen at the ports
   * - R
     - the resolution
   * - R+1
     - ``kill[t]`` with ``all`` clear and ``rob`` of the branch;
       ``fe_redirect[t]`` to ``br_target``
   * - R+2
     - the engine takes the thread's correct path first, ahead of every
       other thread
   * - R+3
     - the first correct-path micro-op is renamed

Every other thread loses at most one rename cycle to the recovery. When
two threads recover in one cycle, both are given slots in R+2.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - two mispredicts of different threads in one cycle
     - both are recovered in the next cycle
   * - mispredicts in two threads and an exception in a third in one
       cycle
     - all three are recovered in the next cycle; the two mispredicted
       threads get the first slots two cycles after the resolutions
   * - two resolutions of one thread in one cycle
     - the older one acts, the younger is ignored
   * - a branch resolves mispredicted in the restore cycle of a younger
       branch of its thread
     - it is recovered in the following cycle, overtaking the younger one
   * - a head exception and a resolution of one thread in one cycle
     - the exception acts
   * - a commit report and a kill of one thread in one cycle
     - both; the reported micro-ops are older than ``kill[t].rob`` and
       committed, and the LSU keeps every store released in that cycle
   * - a writeback or resolution in the killed range in the kill cycle
     - ignored
   * - a late-bus result after the kill cycle for a killed micro-op
     - protocol error (the unit must have dropped it)
   * - restore of a thread while another thread renames in the same cycle
     - the other thread's renaming is unaffected
   * - two stores released in one cycle
     - both, in slot order
   * - APB mode write during a drain
     - PSLVERR, no state change
   * - APB transfer set up in the last reset cycle, or held through reset
     - decoded in the first cycle after reset, completes one cycle later
       (two for a counter read) with the values after reset

Register map
------------

The register block is an AMBA APB slave with 32-bit data and a 12-bit
byte address, clocked by ``clk``. Addresses must be word aligned. The
register map is below, and the timing of a transfer depends only on its
direction and address.

Transfer timing
~~~~~~~~~~~~~~~

A read at an address of 0x100 or above (the counter half of the map) has
exactly one wait state. Every other transfer, a write anywhere or a read
below 0x100, completes in its first access cycle. The rule holds for
refused transfers as well, so an unmapped read at 0x114 waits and one at
0x018 does not. ``pslverr`` is asserted only together with ``pready``.

The block decodes a transfer in the first cycle in which ``psel`` is high
and it holds no decode, whatever ``penable`` shows. In normal operation
that is the setup phase. The decode is held until the transfer completes
or ``psel`` falls, and reset clears it.

.. list-table:: Transfer set up in cycle S
   :header-rows: 1

   * - cycle
     - bus
     - any other transfer
     - read at 0x100 or above
   * - S
     - setup phase
     - decoded, read data and error registered
     - decoded, counter select and error registered
   * - S+1
     - access phase
     - ``pready`` high, ``prdata`` and ``pslverr`` valid, a write takes
       effect at the end of the cycle
     - wait state, ``pready`` low, the counter is sampled into the read
       data register
   * - S+2
     - access phase (counter read only)
     -
     - ``pready`` high, ``prdata`` and ``pslverr`` valid

Transfers may follow each other back to back. The setup phase of the next
transfer can be in the cycle after ``pready``, because the decode is
dropped when a transfer completes, so a run of register transfers takes
two cycles each and a run of counter reads three.

``pready`` is low in every reset cycle, so no transfer completes in reset,
and a transfer decoded before or during reset is forgotten. A transfer
whose setup phase falls in the last reset cycle, or whose access phase the
master holds through reset, is decoded in the first cycle after reset. It
then completes in the second cycle after reset, or in the third for a
counter read, with the data or error of the block after reset (MODE reads
0, a counter holds only events since reset). A transfer
that the master abandons in reset has no effect. Apart from the decode,
the first cycle after reset is a normal cycle.

A register read and every error are decided in the decode cycle. No write
takes effect in a decode cycle, so the block already knows the register
values and the drain state of the access cycle and uses those, except
STATUS.idle, which is the decode cycle's. A counter read is sampled in its
wait state. A setup phase that is not followed by an access phase changes
nothing.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x4B560100
     - constant
   * - 0x004
     - CONFIG
     - RO
     -
     - [3:0] threads, [7:4] rename width, [15:8] checkpoints, [31:16]
       reorder buffer entries
   * - 0x008
     - MODE
     - RW
     - 0
     - [1:0] 0 one thread, 1 two threads, 2 four threads
   * - 0x00C
     - POLICY
     - RW
     - 0
     - [1:0] 0 round robin, 1 ICOUNT, 2 ICOUNT with miss gating
   * - 0x010
     - STATUS
     - RO
     -
     - [0] busy, [2:1] mode in force, [7:4] active threads, one bit per
       thread, [8] idle
   * - 0x014
     - COUNTER_CTRL
     - RW
     - 0
     - [0] write 1 to clear every counter, reads 0
   * - 0x020
     - CAP_INT_REG
     - RW
     - 192
     - [9:0] in-flight integer registers per thread
   * - 0x024
     - CAP_FP_REG
     - RW
     - 128
     - [9:0] in-flight FP registers per thread
   * - 0x028
     - CAP_IQ_A
     - RW
     - 32
     - [5:0] queue A entries per thread
   * - 0x02C
     - CAP_IQ_B
     - RW
     - 32
     - [5:0] queue B entries per thread
   * - 0x030
     - CAP_IQ_MEM
     - RW
     - 40
     - [5:0] memory queue entries per thread
   * - 0x034
     - CAP_IQ_FP
     - RW
     - 32
     - [5:0] FP queue entries per thread
   * - 0x038
     - CAP_CKPT
     - RW
     - 32
     - [5:0] checkpoints per thread
   * - 0x100
     - CYCLES_LO
     - RO
     - 0
     - cycle count [31:0]; a read latches [63:32] for CYCLES_HI
   * - 0x104
     - CYCLES_HI
     - RO
     - 0
     - latched cycle count [63:32]
   * - 0x108
     - ISSUE_USED
     - RO
     - 0
     - issue slots used
   * - 0x10C
     - HORIZONTAL_WASTE
     - RO
     - 0
     - empty issue slots in cycles that issued at least one micro-op
   * - 0x110
     - VERTICAL_WASTE
     - RO
     - 0
     - cycles that issued nothing
   * - 0x200 + 0x80 t
     - RENAMED
     - RO
     - 0
     - micro-ops of thread t taken from the front end
   * - 0x204 + 0x80 t
     - ISSUED
     - RO
     - 0
     - micro-ops of thread t driven on an issue port, replays included
   * - 0x208 + 0x80 t
     - COMMITTED
     - RO
     - 0
     - micro-ops of thread t committed
   * - 0x20C + 0x80 t
     - REPLAY_MISS
     - RO
     - 0
     - ``LD_MISS`` statuses of thread t's loads, each an event of the cycle
       after it
   * - 0x210 + 0x80 t
     - REPLAY_BANK
     - RO
     - 0
     - ``LD_BANK`` statuses of thread t's loads, each an event of the cycle
       after it
   * - 0x220 + 0x80 t + 4 c
     - STALL_c
     - RO
     - 0
     - cycles in which thread t offered micro-ops, had fewer taken, and
       cause c refused the first micro-op not taken (the lowest-numbered
       cause, if several did). The causes are c = 0 recovery, 1 drain,
       2 reorder buffer, 3 load ids, 4 store ids, 5 issue queue, 6 integer
       registers, 7 FP registers, 8 checkpoint, 9 gated and 10 lost
       arbitration.

The reset values of the caps are the product configuration's (the
place-and-route configuration's are 96, 64, 16, 16, 20, 16 and 16). A cap
limits what one thread may hold. Independently of the caps, the engine
keeps six registers of each class, one checkpoint and two entries of each
queue for every other active thread. Counters are 32 bits and wrap, except
the 64-bit cycle count.

``pslverr`` is asserted, and nothing changes, for:

- an unmapped address, read or write (including the thread blocks of
  threads that the configuration does not have, and unaligned addresses);
- a write to a read-only register;
- a MODE value of 3, or of 2 in a two-thread configuration, and a POLICY
  value of 3;
- a MODE write while a drain is in progress (STATUS.busy) in its access
  cycle.

A legal MODE write, even of the current mode, starts a drain. The engine
takes no new micro-ops, sets STATUS.busy, waits until it holds no
micro-op and every released store has drained, switches to the new
partition and clears busy. The threads of each mode are 0 (one thread),
0 and 1 (two threads) and 0 to 3 (four threads). An inactive thread keeps
its architectural registers, so it resumes where it stopped when it is
activated again. POLICY and the caps take effect in the second cycle
after the access cycle W of the write (W+2).

Field bits outside a register's fields are ignored on write and read as
zero. MODE reads back the value last written and STATUS shows the mode in
force. MODE and POLICY legality is judged on bits [1:0]. ``prdata`` is zero
whenever ``pslverr`` is set. A cap reads back the value written, and one
above the largest value the engine holds acts as that value.

Mode drain
~~~~~~~~~~

A MODE write that completes in cycle W raises the drain in W+1, and thread
select takes nothing from W+1 through the second cycle in which the new
mode is in force. That second cycle counts as a reorder buffer stall. A
group that thread select took in W is still on its way. It is in RN1, RN2
and DS in W+1 to W+3 and in the reorder buffer from W+4. The engine's idle
flag is registered, so it shows the state of the cycle before, and the
drain trusts it only from W+5, the first cycle in which it covers that
group. Idle means that every reorder buffer queue is empty and that every
store released on ``st_release`` has been reported on ``st_drained`` in an
earlier cycle. From W+5 on, the engine switches the partition in the cycle
after the first cycle in which it finds idle, and the new mode is in
force, with busy clear, from the cycle after that. For an engine that is
already empty the switch is in W+6 and busy is clear from W+7. The drain
has no time-out and lasts as long as micro-ops or undrained stores remain.

Counters
~~~~~~~~

Thread counters count only while their thread is active. Each counter
adds the events of a cycle to its register at the end of the next cycle
(a stall counter one cycle later), and a read samples the register
together with the events it still holds in its wait state. A counter read
whose access phase completes in cycle X therefore returns every event up
to and including cycle X-2 and none of cycles X-1 and X. CYCLES counts
clock cycles. It is zero in the first cycle after reset and in W+2 after
a clear (below), and a read returns its value in the wait state. Reading CYCLES_LO
latches the upper half for CYCLES_HI in the same wait state.

A write of 1 to COUNTER_CTRL in access cycle W zeroes every counter at
the end of W+1 and drops the events of W and W+1. The earliest counter
read after it is set up in W+1 and sampled in W+2, and returns zero.

The C header ``include/kv_regs.h`` gives the same map for software.
