Load replay models
==================

The replay protocol of the memory scheduler is checked in two Murphi models
before and beside the RTL. Both are sized at the smallest point where
requests collide: one load port, five micro-ops in two queues and a shadow
slot pool that is reused.

.. list-table:: Micro-ops in both models
   :header-rows: 1

   * - name
     - queue
     - source
   * - L1 (load)
     - memory
     - none
   * - MU (multiply)
     - integer A, port 1
     - L1
   * - AX (ALU)
     - integer A, port 0
     - L1
   * - DL (load)
     - memory
     - L1
   * - LY (load)
     - memory
     - AX

Each load's status is chosen freely as hit, miss or bank conflict, so a
load can conflict again and again. A fill arrives at any time after a miss.
One kill can remove every micro-op younger than L1, MU or AX in any cycle.

Pipeline model
--------------

``model/replay_pipe.m`` steps the engine one cycle per rule. It holds the
queue entries with their source ready bits and masks, the dispatch ready
table, RR for each port, the load delay line from S+1 to S+5, the multiply
delay line, the three slots of one load port, and the close and cancel
flops. Slots are handed out in a fixed rotation, so a slot closed at S+5 is
taken again at S+6 whenever a load is there to take it. The only stalls and
bypasses are the ones the contract states: select uses the ready bits of the
previous cycle, an ALU wakes in its select cycle, a multiply at S+2, a load
at S+3, and RR takes a result off the bus of its own cycle.

It checks:

- no micro-op leaves RR without its operands, or with a live slot in its
  mask, so no micro-op executes with data from a load that missed;
- every micro-op that is not killed completes exactly once (liveness, so
  also no deadlock);
- no slot opens while any live mask holds it;
- a cancel returns only micro-ops that depend on the cancelled load, and
  only ones that still hold a queue entry;
- no entry is freed with a live slot in its mask, and no register gets a
  second wakeup without a cancel between.

Covers show that the DR-4 cases and the multiply case are reached: a
consumer in DS in the cancel cycle, a hit close against a capture of the
same cycle, a slot reused at S+6, a multiply killed in RR whose S+2 wakeup
is dropped, the select of a dependent's dependent in the cancel cycle, a
dependent load dropped before its slot opens, a bank conflict back to
ready, and a kill that drops an open slot.

Message model
-------------

``model/replay_msg.m`` drops the clock. Select, register read, the
speculative wakeup, the LSU status, the replay controller, the fill and the
kill are separate rules taken in any order that their senders allow, with
up to three LSU messages in flight and two slots allocated freely. Wakeup,
close and cancel are broadcasts taken by every holder at once. A receiver
stops with an error on a message it does not expect: a wakeup for a source
or register already ready, a close or cancel of a slot that is not open, a
status for a load with no open slot, or a fill for a load that did not
miss. Register read lets a micro-op go only when its mask is empty, which
is what the pipeline model shows. The same ownership, exactly-once and
liveness properties are checked.

What was decided
----------------

- A load's slot is fixed by a rotation of three phases times two ports
  (slot = 2 x phase + port) at S+3. No free list is needed and the reuse at
  S+6 happens on every busy cycle.
- A load killed by a cancel in S+1 to S+3 is dropped from the delay line,
  so it never wakes and never opens its slot. The LSU gets no status for it
  because RR kills it first.
- A status that arrives in the cycle its load is killed is ignored, and
  the kill removes the LSU's later messages. Without this the message model
  stops on a status for a load with no open slot.
- Close and cancel at S+5 are driven from flops and are not gated by a kill
  in that cycle. Every holder of the slot is younger than the load and goes
  with the same kill.
- The dispatch ready read, the masks captured from wakeups and the ready
  table all apply the close and cancel of their own cycle. Each of the three
  variants below breaks one of these and fails.

Runs
----

The models are compiled with ``cc -O2 -mcx16``. Both finish in under a
second and need no cut.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - states
   * - pipeline model
     - no error, every cover hit
     - 1,084
   * - message model
     - no error, every cover hit
     - 3,878
   * - pipeline, dispatch misses the cancel of its cycle (BROKEN 1)
     - ALU op leaves RR speculative, 8 cycles
     -
   * - pipeline, cancelled multiply still wakes at S+2 (BROKEN 2)
     - wakeup for a register already ready, 11 cycles
     -
   * - pipeline, close not applied to same-cycle captures (BROKEN 3)
     - ALU op leaves RR speculative, 8 cycles
     -
   * - message model, kill leaves the LSU status in flight (BROKEN 1)
     - status for a load with no open slot, 14 steps
     -
   * - message model, cancel leaves the ready table (BROKEN 2)
     - wakeup for a register already ready, 7 steps
     -

The pipeline model runs with deadlock detection off, because a finished run
has only the idle cycle left, and relies on its liveness property. The
message model runs with ``--deadlock-detection stuck``. A variant is run by
setting the constant ``BROKEN`` in a copy of the model.

Each counterexample is a directed case of the memory scheduler testbench:
``ds_cancel`` for dispatch in the cancel cycle, ``hit_chain`` and
``ds_close`` for the close against same-cycle captures (the testbench's
ALU wakes at S+5 with the bit still set), ``miss_chain`` for the cancelled
multiply, and ``kill_at_status`` for the status of a killed load.

What the models leave out
-------------------------

- Data values, the second load port and the store port. The read-port
  budget is a select rule and is tested in simulation only.
- More than one thread and more than one kill per run.
- Tag reuse. A killed micro-op's register keeps any stale bit in the ready
  table, which is harmless because dispatch clears the ready bit of every
  new destination, and the models exclude killed registers from the slot
  checks.
- Miss latency, which is any number of cycles.
