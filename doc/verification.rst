Verification
============

The top-level testbench (``dv/tb``) drives ``kv_engine`` through its ports
from behavioral models of the front end, the execution units and the LSU.
Every thread runs a program image in its own memory space. A
transaction-level reference model executes the same image in order, and the
scoreboard compares each thread's commit stream with it. The reference model
is in turn compared with QEMU's RISC-V user-mode emulation, which we use in
place of Spike because no package registry here serves Spike.

The testbench and the reference model were written from the interface
specification alone, without reading the RTL.

Testbench
---------

Every model runs in one clocked process of ``tb``. At each rising edge it
reads what the engine's ports showed in the cycle that ends, updates the
models in a fixed order (scoreboard, front end, LSU, execution units) and
drives the inputs of the next cycle with nonblocking assignments. The ALU
and branch results of ports 0 to 3 are the exception: they are computed
combinationally from ``iss`` because the specification puts them on the bus
in the issue cycle. Reset is released at a falling clock edge, so the first
cycle after reset is the one in whose middle ``rst_n`` rises.

With ``+INPUT_SKEW`` the inputs of each cycle are applied 0.9 ns after the
rising edge instead of with it. ``+OUTPUT_CHECKS`` then samples every
output 0.2 ns after the edge and again 2.6 ns after it, just before the next
edge, and fails a cycle in which anything but ``fe_take`` and the issue
valids changed in between, unless ``rst_n`` did. A combinational path from
any input to those outputs shows up this way, because the inputs then move
in the middle of the cycle. APB inputs move at the falling edge in every
test.

Front end
~~~~~~~~~

Each thread has an instruction-set model of its own (the oracle) that walks
the correct path as micro-ops are fetched, so the front end predicts every
branch correctly unless it is told to mispredict. With ``+MISPREDICT_PCT=n``
a conditional branch or JALR on the correct path is predicted wrongly with
probability n percent. The front end then fetches the wrong path from the
image with a static predictor (backward taken, JAL to its target, JALR to
the next word) and supplies NOPs outside the image until it is redirected.
An instruction that faults on the correct path is also followed by
wrong-path fetch, so that a trap is always taken from the middle of a group.

The prediction of every micro-op is stored under its ``fe_tag`` (the low 16
bits of a per-thread fetch count), and the branch unit reads it back from
the tag that the issue port returns. A mispredict redirect is matched to the
oldest mispredicted resolution of that thread in the cycle before it. A
refetch redirect rolls the oracle back to the oldest uncommitted
instruction, which the oracle keeps an undo record for.

The front end keeps a 12-entry buffer and offers up to six micro-ops a
cycle, or a random smaller number with ``+FE_THROTTLE_PCT``. A scenario
can also set the most that a thread offers in a cycle. It checks that
the engine takes no more than it offered, no micro-op past one with
``needs_ckpt``, and nothing in a redirect cycle.

Execution units and LSU
~~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "unit", "timing from the issue cycle D"

   "ALU, branch (ports 0 to 3)", "bus of the port in D"
   "multiply (port 1)", "bus 1 in D+2"
   "integer to FP (port 1)", "bus 1 in D+3"
   "FP (ports 7, 8)", "bus 6 or 7 in D+3"
   "divide, FP divide", "late bus, 11 to 39 cycles after D, one at a time per class"
   "load hit", "status in D+2, data on bus 4 or 5 in D+3"
   "load miss (``+MISS_PCT``)", "status in D+2, data on the late bus from D+23"
   "bank conflict (``+BANK_PCT``)", "status in D+2, nothing else"
   "store", "``st_done`` from D to D+2, in order, one a cycle"

Load misses and divides of one class share the late bus, oldest ready
first. FP results use SystemVerilog ``real``, which gives IEEE double
results with round to nearest even. NaN results are replaced by the
canonical NaN.

The LSU keeps a store queue per thread indexed by ``sq_id``:

- A load reads memory, then released stores in release order, then issued
  older stores (by reorder buffer age) in program order.
- A store that is issued after a younger load of its thread has read the
  same bytes reports the oldest such load on ``order_viol`` in the cycle of
  its own ``st_done``.
- Released stores drain in order, at most two a cycle per thread, with
  random stalls set by ``+DRAIN_STALL_PCT`` (default 20).
- ``miss_pending[t]`` is high from a miss status until its fill.
  ``+MISS_LATENCY`` changes the miss latency and ``+MISS_THREADS`` (a
  thread mask) limits misses to some threads.

Every unit drops killed micro-ops from the cycle after the kill is seen,
and released stores are never dropped. The LSU takes the store releases of
a cycle before its kill, so a store released in its thread's kill cycle is
kept, and the release must name a store older than ``kill[t].rob``. These
are errors:

- after a full flush, a store older than the flush's recovery point that is
  still unreleased, because it is committed and was never released
- a load or store of a killed micro-op on ports 4 to 6 in the kill cycle or
  in the three cycles after it, which is also not executed (no new
  micro-op of the thread can reach a port that early, since its correct
  path is renamed two cycles after the kill at the earliest)

Whether a kill takes a micro-op is decided by the testbench's own rule in
``dv/unit/common/tb_kill_pkg.sv``, which the unit testbenches share, and
not by the functions of ``kv_pkg``. A kill with ``all`` set takes every
uncommitted micro-op of the thread whatever its id, and one with ``all``
clear takes the ids younger than ``rob`` by the wrap-bit rule of the
interface specification (Kill). The LSU counts the released stores still
waiting to drain when their thread is flushed, and those that a branch kill
compares as younger (once the thread's ids have wrapped past them).

Exceptions
~~~~~~~~~~

.. csv-table::
   :header: "cause", "raised by"

   "2 illegal instruction", "decoder: encodings outside the supported set below, any CSR instruction, and FP arithmetic with a static rounding mode other than round to nearest even"
   "3 breakpoint, 8 environment call", "decoder (EBREAK, ECALL)"
   "4 and 6 misaligned load and store", "LSU, address not a multiple of the access size"
   "5 and 7 load and store access fault", "LSU, access outside 0x10000 to 0x4FFFF"
   "1 instruction access fault", "front end, correct-path fetch outside 0x10000 to 0x4FFFF"
   "none", "wrong-path fetch outside the image returns NOPs"

Interrupts and resumed traps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``trap_vector[t]`` holds 0x100 + 0x40 t in every test, and a trap redirect
must go there. The front end stands in for a handler of no length: it
checks the redirect PC against the vector and then fetches where the
handler would return. The vector cannot follow the head, because the
engine may sample it before the commits of the last cycles are reported.

With ``+IRQ_PERMILLE=n`` each running thread raises ``irq`` with
probability n per thousand cycles and holds it until its interrupt trap. The
handler returns to the interrupted PC. The scoreboard expects ``is_irq``,
cause zero and the head PC, and does not step the reference model, and the
front end restarts like a refetch.

With ``+RESUME`` every exception but ECALL returns to the next instruction,
and the reference model skips the faulting instruction. ``+FAULT_PCT=n``
puts loads from address 0 and illegal words into n percent of a random
image, so that a thread can trap many times.

Held fills and directed scenarios
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``+HOLD_FILLS`` every load that does not fault misses, and its fill
waits until the scenario driver releases it. ``+SCENARIO=name`` gives each
thread a short straight-line program, and loads are found by thread and
address because the load ports carry no PC. The recovery scenarios run in
rounds. The driver waits until each actor's load is held, then releases
the fills so that the actors' events (a branch's kill or a trap record)
land on one target cycle. It keeps the shortest fill-to-event delay seen,
because a branch that loses its port comes a cycle late.
``+CHECK_ROB_LIMIT`` fails a test in which a thread has more micro-ops
taken, not committed and not killed than its reorder buffer queue holds.
In resumed tests an ECALL returns unless a7 holds 93.

``+HOLD_THREADS=mask`` restricts ``+HOLD_FILLS`` to the threads of the
mask, and the loads of the other threads hit or miss as usual. A scenario
image can name branches that the front end mispredicts every time they are
on the correct path, so that one thread recovers in every round while the
others run streams without a mispredict. A scenario can also gate the front
end at a PC, and nothing from that micro-op on is offered until the driver
lifts the gate.

In the recovery scenarios the driver checks every kill of an actor's
branch. In the cycle after the kill, two cycles after
the resolution, the thread must have micro-ops taken, which puts its first
correct-path micro-op into rename in R+3. These tests also run with
``+CHECK_RECOVERY`` and ``+TARGET_RECOVERY``, which check the same from the
front end's side and allow every other thread one lost rename cycle. Each
round is judged at its kill for the case that its scenario is built for.
``+REQUIRE_CASES=n`` fails a run that reaches that case in fewer than n
rounds, or, in the wakeup scenarios, with fewer than n consumers at each
offset that the test table names.

The wakeup scenarios run one thread for 40 episodes. Each episode holds a
load's fill and gates the consumer in the front end. The driver times the
fill and the lifting of the gate so that the consumer's DS cycle, three
cycles after its take, falls on a chosen offset from the wakeup under test,
and it sweeps five offsets in turn. The offset reached is measured at the
ports. An ALU producer wakes in its select cycle, two cycles before its
issue, and a load is selected two cycles before its issue. A consumer taken
at least six cycles before the cycle in which the issue timing of
``doc/interface.rst`` puts its last issue (D+1 after an ALU producer, X+4
after a late-bus result) must issue exactly then. A consumer taken later
must issue no earlier than that cycle and no later than six cycles after
its take. The cycle watchdog and a limit of 400 cycles per episode catch a
consumer that never wakes, and the scoreboard checks its value.

Limit rounds
~~~~~~~~~~~~

The scenario ``limit_held`` holds one resource of a thread at its limit
behind a mispredicted branch and then recovers the thread. The threads of
``+BOUND_THREADS`` (a mask, thread 0 by default) run rounds of a blocking
load, the branch's load and the branch, which is mispredicted into a
wrong-path block of one kind of micro-op. The block is longer than any
limit, so the thread's takes stop at the limit of that kind. The correct
path starts with six micro-ops of the same kind. Once every bound thread
has been refused at its limit for eight cycles in a row with the late
buses idle, or 400 cycles after the round's loads were held, the driver
releases the branch's load
so that the kill lands on a target cycle, and the blocking load four
cycles after the kill, so nothing younger than it commits before the
correct path is taken. Every other load of a bound thread is filled at
once. ``+LIMITS`` lists the kinds, which the rounds take in turn,
``+LIMIT_ROUNDS`` rounds each.

.. csv-table::
   :header: "kind", "micro-ops of the block", "limit of one thread"

   "``rob``", "fences", "its reorder buffer queue"
   "``lq``", "loads to x0, which take no register", "its load ids"
   "``sq``", "stores", "its store ids, which a store holds until it drains"
   "``iq_a``", "multiplies on the blocking load", "``CAP_IQ_A``, or queue A less the other threads' holdings"
   "``iq_b``", "divides on the blocking load", "``CAP_IQ_B``, or queue B less the other threads' holdings"
   "``iq_mem``", "loads based on the blocking load", "``CAP_IQ_MEM``, or the memory queue less the other threads' holdings"
   "``iq_fp``", "FP adds on an FP blocking load", "``CAP_IQ_FP``, or the FP queue less the other threads' holdings"
   "``int``", "integer destinations", "``CAP_INT_REG``, or the 192 free registers less the other threads' holdings"
   "``fp``", "FP destinations", "``CAP_FP_REG``, or the 128 free registers less the other threads' holdings"
   "``ckpt``", "branches on the blocking load", "``CAP_CKPT``, or the 32 checkpoints less the other threads' holdings"

Another thread's holding counts as at least its reserve (two queue
entries, six registers, one checkpoint). The caps are written through APB
with the mode when their plusargs are given. A round counts when the
thread held exactly its limit in R, as the ports show it, and was refused
the next micro-op of the kind in R. With two bound threads the second
one's branch is planned a cycle after the first one's, and the round
counts only when both threads count and their kills fall in adjacent
cycles. The driver checks the take in R+2 at every kill, and
``+REQUIRE_CASES=n`` fails a run in which any kind counts in fewer than n
rounds.

With ``+LIMIT_LAST`` a filler of the kind stands between the branch's load
and the branch. Its length comes from the mode and the caps, so that the
branch is the last micro-op of the kind's resource that the thread can
take. The wrong path then holds nothing of the kind (its first jump may
still be taken), the recovery frees none of it, and the correct path must
wait until the blocking load lets the round commit. A round also needs no
micro-op of the kind younger than the branch in R, and the take in R+2 is
not required. Queues A and B are left out of this form, because steering
may put the branch itself in either integer queue.

Threads outside ``+BOUND_THREADS`` run independent ALU micro-ops. While
rounds run they offer one micro-op a cycle between them, in turn, so that
the bound threads still fill under ICOUNT and miss gating.
``+TARGET_LOSS`` checks the rename cycles that those threads lose, as
``+TARGET_RECOVERY`` does, and requires at least one measurement when such
a thread is active. It does not check the take after the resolution, which
the driver does.

Limits at the ports
~~~~~~~~~~~~~~~~~~~

With ``+CHECK_LIMITS`` the testbench counts in every cycle what each
thread holds of each kind of the table above, and fails a cycle in which:

- a thread holds more than its cap, or more than its mode's split of the
  reorder buffer, load ids or store ids
- the threads together hold more than the resource has
- a thread that alone took the kind in the cycle holds more than the
  resource less, for every other active thread, the larger of its reserve
  and its holding.

Each count is a lower bound of the engine's own, so the check cannot fail
a correct engine. A micro-op leaves a count in the cycle that its commit
report, drain, kill or (for a checkpoint) its branch's issue shows at the
ports, which the engine cannot act on earlier. A queue entry counts only
when its micro-op was taken at least two cycles before and has not issued,
because select comes two cycles before the issue port, and the reserve
check of a queue looks at the takes of that earlier cycle. Store ids count
stores taken and not killed, and released stores not yet drained. Queue A
counts multiplies and integer-to-FP moves only and queue B divides only,
because the ports show where an ALU micro-op or branch was steered only when
it issues. The check can therefore see an over-grant a few cycles late, or
not at all when releases hide it.

Probe images
~~~~~~~~~~~~

``+PROBE`` picks one of three straight-line images of ``tb_probe_pkg``,
each for one thread:

- ``cap_write`` runs eight rounds. Each holds a load at the head and
  offers a run of one kind behind it (integer or FP destinations, one of
  the four queues, or checkpoints). The testbench then writes the kind's
  cap below what the thread holds, as the round starts for a queue and
  past 60 registers or 20 checkpoints otherwise. From W+2, two cycles
  after the write's access cycle W, the thread must take nothing of the
  kind while the limit count of the section above holds at least the new
  cap, and it must be refused at least once in the 40 cycles judged. The
  cap then goes back to its reset value and the load is filled. The last
  round writes a cap of zero. Nothing is judged in W+1.
- ``reset_stream`` alternates load misses with runs of 240 ALU micro-ops,
  so with ``+MISS_PCT=100`` the engine is full most of the time.
  ``+SHORT_RESETS=n`` drops ``rst_n`` for one cycle (``+SHORT_RESET_CYCLES``
  changes that) every ``+SHORT_RESET_GAP`` cycles, and the program starts
  again after each reset. Its first six micro-ops all have destinations.
  They are offered in the first cycle after the reset and must all be
  taken, because the engine is empty then. ``+SHORT_RESET_READS=n`` runs
  before traffic and sets up a CYCLES_LO read whose wait state is a reset
  of one cycle, in which the master drops ``psel``. ``pready`` and
  ``pslverr`` must stay low in that cycle and the two after it, and the
  next CYCLES_LO read must count from zero in the first cycle after the
  reset.
- ``replay_pairs`` holds 40 groups of two loads and one dependent of each.
  The front end offers each group alone, at least 30 cycles after the one
  before, and all four must be taken in one cycle. Both loads miss (with
  ``+MISS_PCT=100``), or with ``+PAIR_BANK`` both meet one bank conflict,
  and both statuses must come in one cycle. Each miss or conflict cancels
  the wakeup of its own dependent, so REPLAY_MISS or REPLAY_BANK of thread
  0 must read 80.

Forced corners
~~~~~~~~~~~~~~

With ``+FORCE_CORNERS`` the branch unit builds recoveries that meet,
whenever the ports give it the chance:

- When ports 0 and 2 resolve branches with ``needs_ckpt`` of two different
  threads in one cycle, both resolve mispredicted (a double recovery).
- When a branch with ``needs_ckpt`` resolves in the kill cycle of a younger
  branch of its own thread, it resolves mispredicted (an overtaking
  restore).

A forced mispredict names the branch's correct target, so the thread
refetches the path it had and its commit stream does not change. The front
end treats it like a correctly predicted branch that resolved on stale
data.

With ``+INJECT_FAULTS`` an ALU micro-op of a thread is given a fault of
cause 24 when it issues on ports 0 to 3 as the thread's oldest unreported
instruction, at most once in 24 cycles per thread. It is then at the head,
so it traps three cycles later. The handler returns to the faulting
instruction, which runs again, and the scoreboard accepts the trap only at
the PC of an injected fault. A forced double recovery two cycles after an
injection in a third thread makes the three recoveries meet in one cycle.
The testbench counts forced doubles, those with an injected fault in a
third thread, and forced overtaking restores, and ``+REQUIRE_FORCED_DOUBLE``,
``+REQUIRE_FORCED_TRIPLE`` and ``+REQUIRE_FORCED_OVERTAKE`` set the least
number of each that a run must see.

Scenarios can force one branch to mispredict by its PC through the same
path.

Micro-op encoding
-----------------

``func[7:0]`` holds the operation and ``func[8]`` selects ``imm`` as the
second operand. ``imm`` holds the sign-extended immediate, the U-type value
shifted into place, or the branch offset. A destination x0 is sent with its
valid bit set, and the scoreboard ignores it.

.. csv-table::
   :header: "class", "operations (``func[7:0]``)"

   "``UC_ALU``", "0 to 16: add, sub, sll, slt, sltu, xor, srl, sra, or, and, addw, subw, sllw, srlw, sraw, lui, auipc"
   "``UC_BR``", "32 to 39: beq, bne, blt, bge, bltu, bgeu, jal, jalr"
   "``UC_MUL``", "48 to 52: mul, mulh, mulhsu, mulhu, mulw"
   "``UC_DIV``", "64 to 71: div, divu, rem, remu, divw, divuw, remw, remuw"
   "``UC_I2F``", "80 to 83: fmv.d.x, fmv.w.x, fcvt.d.w, fcvt.d.l"
   "``UC_LOAD``", "96 to 104: lb, lh, lw, ld, lbu, lhu, lwu, flw, fld"
   "``UC_STORE``", "112 to 117: sb, sh, sw, sd, fsw, fsd"
   "``UC_FP``", "128 to 140: fadd.d, fsub.d, fmul.d, feq.d, flt.d, fle.d, fsgnj.d, fsgnjn.d, fsgnjx.d, fmv.x.d, fmv.x.w, fcvt.w.d and fcvt.l.d (round towards zero only)"
   "``UC_FDIV``", "160, 161: fdiv.d, fsqrt.d"
   "``UC_NONE``", "176 to 178: fence, ECALL or EBREAK, illegal instruction"

Checking
--------

The scoreboard holds one reference model per thread. It steps the model at
every commit and checks:

- the PC, so a lost, duplicated or reordered commit fails at once
- the destination class, architectural register and valid bit
- the value, which is the last value seen on any writeback bus for the
  committed ``dst_tag`` before the commit cycle (writebacks in the killed
  range of a kill cycle are ignored, as the engine ignores them)
- ``is_load`` and ``is_store``
- every trap record against the model's next instruction: cause and PC, and
  ``tval`` for exceptions raised by the LSU. With ``+FE_TVAL`` the ``tval``
  of exceptions found by the front end is compared too, against the table
  of the interface specification (Traps and interrupts). A trap ends the
  thread.

Commit reports lag the commit by a cycle (``doc/interface.rst``, Commit),
so the scoreboard also checks the reports around kills and traps:

- In a thread's kill cycle, every micro-op of the thread on ``cm`` and
  every store on ``st_release`` must be older than ``kill[t].rob``, for
  both kill forms.
- In the cycle after a thread's kill cycle, nothing of the thread may be
  reported or released.
- A trap record must come with a full-flush kill and a redirect of its
  thread. For an exception, no micro-op of the thread may be reported in
  the trap cycle. Let C be the cycle in which ``cm`` last reported a
  micro-op of the thread. When the exception came on a writeback bus in
  cycle X with X+3 at most C+1, or from the front end at least eight cycles
  before C, the trap must come in exactly C+1. When X+3 is later than C+1,
  the trap must not come before X+3. The specification allows a later
  trap there, and the testbench counts those. The faulting micro-op is
  found by ``kill[t].rob`` of the flush.

Two more checks follow every micro-op by its thread and reorder buffer
id. A mirror of the micro-ops taken from the front end fails any issue,
on any port, whose id is not in flight or whose class, function,
immediate or destination tag differ from the micro-op taken with that id.
It pauses after a mode change in mid-traffic until the thread's next
commit, because the specification does not say where a thread's ids start
after a mode change. The scoreboard also fails a commit whose destination
tag was last written by another micro-op, even when the value matches.
``+MEASURE_SELECT`` prints how many killed loads counted as due for select
in the kill cycle issued later than that.

At the end of a test the LSU memory of each thread, after every released
store has drained, must equal the reference model's memory. The testbench
also checks the port rules that it can see: each class on its own ports,
no killed micro-op issued, no second divide while the divider is busy, no
two results due on one bus, store releases that name an issued store.

Checkers bound inside the engine run in every top-level test:

- ``kv_select_chk`` follows each micro-op from select to commit or kill. It
  fails any reselect whose earlier select carried no shadow slot that was
  later cancelled (or was not a bank-conflicting load), a double select in
  one cycle, and a cancel or close that no load status accounts for. It
  prints the reselects by cause at the end of a test.
- ``kv_regs_chk`` checks that every physical register is exactly one of
  free, mapped or awaiting release, with the strengthening invariants of
  the proof that have a concurrent form (``doc/formal.rst``).
- ``kv_engine_chk`` checks one valid map entry per thread and architectural
  register, and that a flush of one thread changes no other thread's
  state. In the cycle after a kill, every thread not killed is compared
  with the cycle before: the valid bit, owner and name of each map entry it
  owns in both classes, its committed-vector bits, the in-flight bit,
  owner and id of its registers in the free lists, its reorder buffer head
  and tail, and the used bit, thread, id and snapshot of each of its
  checkpoints, allowing only its own renames, commits, dispatch and
  resolutions.

Any failed check reports ``$error`` with a one-line reason. A test passes
only when every active thread has trapped as its reference model does and
no error was reported, and it then prints ``TEST PASSED <name>``. The
watchdog (``+WATCHDOG``, in cycles) fails a test that does not finish.

Reference model against QEMU
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

QEMU runs each ELF with one instruction per block and logs the register
state before every instruction. ``scripts/commitlog.py`` reduces that log to
the PC and the registers each instruction changed, and checks a commit log
of the testbench against it: equal PCs, no other register changed, the
written register holding the logged value afterwards, the same length, and
an exit trap at the end. With ``+REF_ONLY`` the testbench runs the reference
model alone and writes the same log. A random image is written out with
``+DUMP_IMAGE`` and wrapped into an ELF file for the same comparison.

Tests
-----

The tests are in ``dv/tests/top.list``. Every test takes ``+MODE``
(``smt1``, ``smt2``, ``smt4``) and ``+POLICY`` (``rr``, ``icount``,
``icount_gate``), which the testbench writes through APB after reset and
before traffic. A test that names its own mode or policy in the list keeps
it (see Running the tests). All active threads run their own copy of the
program. Tests marked random start the engine from a random two-state
register state.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``tb_qsort``
     - a C program with perfect prediction
   * - ``tb_qsort_mispredict``
     - the same with 10% of branches mispredicted, so recovery and
       wrong-path fetch are exercised
   * - ``tb_fpmix``, ``tb_intmix_miss``
     - mixed integer and FP programs, with misses and bank conflicts
   * - ``tb_random_all``, ``_ports``, ``_int``, ``_fp``, ``_mem``, ``_ctrl``
     - random images over every class and port, with class mixes and a
       dependence distance (``+MIX``, ``+DEP``, ``+LENGTH``)
   * - ``tb_random_backpressure``
     - random front-end throttling and slow store drain
   * - ``tb_burst_alu``
     - independent ALU micro-ops offered at full width
   * - ``tb_random_init``
     - a random image from a random initial state
   * - ``tb_fault_load``, ``tb_misaligned_load``, ``tb_fault_store``
     - a faulting memory access in the middle of a group
   * - ``tb_ecall``
     - an exit call with younger micro-ops behind it
   * - ``tb_fetch_fault_tval``, ``tb_illegal_tval``, ``tb_ebreak_tval``,
       ``tb_ecall_tval``
     - cause, PC and ``tval`` of a front-end exception in the middle of a
       group: a JALR below memory, an illegal word, an EBREAK and the exit
       call
   * - ``tb_reset_traffic``
     - reset in the middle of a program from a random initial state, an
       ID read and a micro-op offer in the first cycle after reset, and the
       program run again to its end
   * - ``tb_smt2_*_random``, ``tb_smt4_*_random``
     - random images in two and four threads under each policy, with
       mispredicts, misses and bank conflicts
   * - ``tb_smt1_gate_random``
     - a random image in one thread under ICOUNT with miss gating, with 10%
       misses, mispredicts and bank conflicts, the counters, and no gap of
       2,000 cycles without a commit
   * - ``tb_smt2_programs``, ``tb_smt4_programs``
     - a different C program in each thread
   * - ``tb_mode_switch``
     - a MODE write from four threads to one in mid-traffic, a second
       write refused during the drain, one-thread traffic, and the switch
       back to four threads
   * - ``tb_apb``
     - reset values, caps, field bits, every ``pslverr`` case, and the
       drain of an idle engine (busy in W+2 and W+6, clear in W+8)
   * - ``tb_recovery_short``
     - the recovery target on a short independent stream
   * - ``tb_recovery_short_icount``
     - the same stream at simulator seed 4 under ICOUNT, where thread 0's
       first offer is a load with its load-id split full for several
       cycles while another thread recovers
   * - ``tb_corner_recoveries``
     - a random control stream in four threads with forced corners and
       injected faults: at least 20 double recoveries, 2 of them with an
       injected fault in a third thread, and 2 overtaking restores, besides
       the recovery checks
   * - ``tb_corner_rounds``
     - directed rounds with held fills: mispredicts in threads 0 and 1 and
       a fault in thread 2 lined up on one cycle, and thread 3's older
       branch overtaking a younger branch's restore
   * - ``tb_corner_recoveries_random``
     - the random control stream with simultaneous recoveries, nothing
       forced
   * - ``tb_queue_full_recovery``
     - two threads recover in one cycle while queue A holds one thread's
       wrong-path multiplies, and both must be taken two cycles after the
       resolution. Forced corners are on, and at least one double recovery
       must be forced at the ports
   * - ``tb_issue_timing``
     - at the issue ports, each dependent in the cycle its producer's
       latency gives: ALU chains, a load chain, a multiply chain, rounds of
       integer to FP, FP, FP to integer and ALU across the queues, and
       divides and FP divides, whose dependents follow the late bus by four
       cycles. Micro-ops of ports 4 to 8 and the late buses are matched to
       their PC through the commit of their id.
   * - ``tb_flush_commit``
     - thread 2 commits two ``addi``, traps on an ECALL, returns and keeps
       renaming, 24 times, while the other threads run random programs
   * - ``tb_rob_fill``
     - each thread fills its reorder buffer queue behind a held load and
       refills it as entries retire, never holding more than its queue
   * - ``tb_mem_queue_full``
     - one thread. In each of 8 episodes, 44 loads and stores take their
       base from one held load. An episode counts when 40 of them, the
       whole memory queue, have waited unissued for eight cycles with the
       next one refused, and 6 must count. More than 40 waiting fails
   * - ``tb_mem_queue_share``
     - as ``tb_mem_queue_full`` in two threads, with thread 1 running ALU
       micro-ops. Thread 0's episodes count at 38 waiting, the queue less
       thread 1's reserve, and more than 38 fails
   * - ``tb_reset_ports``
     - outputs low in every reset cycle with random inputs, APB transfers
       set up in the last reset cycle and held through mid-traffic resets,
       which the testbench holds until ``pready``, an offer with destination registers taken in the first cycle
       after reset, reset values, and registered outputs with the inputs
       moved to the middle of the cycle
   * - ``tb_corner_cancel``
     - load cancels with a dependent's dependent in flight
   * - ``tb_corner_hold_regs``
     - thread 0 misses on every load for 400 cycles while thread 1 keeps
       committing
   * - ``tb_corner_released_kill``
     - released stores waiting through flushes and wrapped branch kills
   * - ``tb_irq_head``
     - interrupts taken at the head in two threads
   * - ``tb_irq_branch``
     - two threads, branch-heavy streams with 40% mispredicts and
       frequent interrupts, so that an interrupt at a thread's head meets a
       mispredict of the same thread
   * - ``tb_fp_reg_cap``
     - four threads of FP micro-ops with CAP_FP_REG at 8, so that every
       thread stalls on FP registers
   * - ``tb_ckpt_full_restore``
     - one thread holds every checkpoint with branches on held loads, a
       middle branch resolves first, a new branch group must be renamed on
       its checkpoint, then the oldest branch is forced to mispredict, three
       times. The commit stream and values must match the model.
   * - ``tb_kill_issue_stage``
     - two threads run an independent stream with 70% of the branches
       mispredicted and 30% load misses, and at least 50 mispredict kills
       must meet a wrong-path load issued in the cycle before them, so that
       loads selected just before the kill are on their way to the ports
   * - ``tb_flush_after_commit``
     - ``tb_flush_commit`` with interrupts: at least 8 exception traps in
       the cycle after a commit report of their thread, and at least 4
       interrupts whose kill cycle or the cycle before it reports older
       micro-ops of the thread
   * - ``tb_refetch_release``
     - two threads store a divide's result and load it back at once, 24
       times, so every load is refetched after a violation. At least 8
       stores must be released in the kill cycle of the refetch or in one
       of the two cycles before it, and the refetched load must read the
       store's data
   * - ``tb_kill_tag_reuse``
     - random dependent programs in four threads with 20% of branches
       mispredicted, and at least 50 destination tags of micro-ops killed
       within three cycles of their issue handed to a new micro-op within
       300 cycles. Commit values show any stale wakeup or writeback.
   * - ``tb_kill_load_reuse``
     - four threads run images of load chains behind branches
       (``+LOAD_CHAINS``), with loads on both sides of every branch, half
       of the branches mispredicted, 15% misses of 100 cycles, 10% bank
       conflicts and 24 integer registers per thread
       (``+CAP_INT_REG``), so that killed loads meet their select cycle and
       their tags are given out again soon. It requires at least 40 kills
       meeting a load issued the cycle before, 20 meeting a load due for
       select in the kill cycle, and 150 killed tags reused within 300
       cycles, 80 of them within 32
   * - ``tb_tr9_queue_share``
     - two threads. Thread 0 puts 12 multiplies on a held load, then 12
       fences and a branch on another held load, which resolves
       mispredicted, and up to 40 wrong-path multiplies on the first load.
       The multiplies ahead of the branch steer it to queue B, and their
       load is released at the kill. A round starts once the multiplies of
       earlier rounds have committed. The correct path starts with a
       multiply, and thread 1 runs independent ALU micro-ops. A round
       counts when at least 16 multiplies wait at the kill and a multiply
       was refused in R, and 8 of 12 rounds must count
   * - ``tb_tr9_queue_share_b``
     - as ``tb_tr9_queue_share`` with divides, which fill queue B and
       steer the branch to queue A, in place of the multiplies, and a
       correct path that starts with a divide
   * - ``tb_tr9_regs_held``
     - two threads. Thread 0's wrong path puts 124 independent integer
       destinations behind a held load, and its correct path starts with
       six. Thread 1 holds most of the rest of the pool behind held loads
       of its own, released 4, 12 or 14 cycles before thread 0's kill. A
       round counts when thread 0 held at least 7/8 of its reorder buffer
       queue in R and thread 1 took integer destinations in R+1, and 6 of
       12 rounds must count. From the start, and from R+5 of each recovery
       of thread 0, until thread 0 has been refused for eight cycles in a
       row or the round's fills are planned, thread 1 offers one micro-op a
       cycle, so that thread 0 refills first under every policy
   * - ``tb_tr9_ckpt_held``
     - two threads. Thread 0's wrong path holds 40 branches on one held
       load, more than the 31 checkpoints it may hold, and its correct
       path starts with a branch. Thread 1 runs ALU micro-ops, paced as in
       ``tb_tr9_regs_held`` while thread 0 refills. A round counts when the
       thread had 31 unresolved branches and was refused a branch in R, and
       8 of 12 rounds must count
   * - ``tb_tr10_double``
     - four threads. Threads 0 and 1 mispredict on held loads lined up on
       one cycle, with wrong paths of fences that take no register, while
       threads 2 and 3 run streams of integer destinations over the ALU,
       load and FP ports. Threads 2 and 3 offer nothing in the eight
       cycles before each planned kill, until thread 0 or 1 resolves, so
       that the pre-picked tags are refilled by R+1. Both recovering
       threads must be taken in R+2. A round counts when both are killed in one cycle and threads 2 and 3
       took six integer destinations in it, and 4 of 36 rounds must count.
       Thread 0 adds an independent ALU micro-op in every other pair of
       rounds and thread 1 in odd rounds, and each round's target moves by
       the round number modulo four, so that the branches can meet on
       different ports and the round robin order turns between rounds.
       Steering still puts both branches on one port in some rounds
   * - ``tb_tr11_write_wake``
     - one thread. An ALU producer waits for a held fill, and its
       consumer's DS cycle is swept from one cycle before the producer's
       wakeup to three after it. The producer must issue at X+4 and the
       consumer by the rule of the wakeup scenarios, with at least 4
       consumers at each of the offsets 0, 1 and 2
   * - ``tb_tr11_spec_cancel``
     - one thread. A consumer's DS cycle is swept around S+3 of its load,
       the cycle after the load's speculative wakeup, and the load misses.
       Apart from an issue on the hit assumption by D+4, the consumer must
       not issue before X+4 of the fill, and its last issue is judged by
       the rule of the wakeup scenarios. At least 4 consumers at S+3
   * - ``tb_tr11_late_wake``
     - one thread. A consumer of a held fill has its DS cycle swept from X
       to X+4 of the fill, with at least 4 consumers at each of X+1, X+2
       and X+3
   * - ``tb_tr12_pool_held``
     - one thread. In each round a held load blocks commit, 40 integer
       destinations follow it, and then a branch on a second held load is
       mispredicted into a block of integer destinations, which runs the
       thread out of free integer registers. The correct path starts with
       an integer destination, and the thread must be taken in R+2. The
       blocking load is released four cycles after the kill. A round
       counts when the thread was refused integer destinations in the
       eight cycles up to R with room in its reorder buffer queue, and 8
       of 12 rounds must count
   * - ``tb_tr13_cap_held``
     - four threads with CAP_INT_REG at 48. Thread 0 runs the rounds of
       ``tb_tr12_pool_held`` with 16 destinations ahead of the branch, so
       that it sits at its cap. Threads 1 to 3 run FP square roots, each
       with 60 fences behind it, and take no integer register. A round
       counts when thread 0 held 48 integer destinations in R and was
       refused them in the eight cycles up to R, and no other thread took
       one in R or R+1. 8 of 12 rounds must count
   * - ``tb_tr14_mode_offers``, ``_2to4``, ``_4to1``, ``_chain``
     - MODE written while all four front ends offer, first in the first
       cycles of offers and then in mid-traffic: from one thread after
       reset to four, then to one, two and four threads; from two to four,
       one and four; from four to one, two and four. In ``_chain`` (one to
       four, two, four, one and four threads) each later write follows the
       STATUS read that ends the drain before it, so that its access cycle
       meets the first takes into empty queues, and at least one must.
       Something must be taken in the access cycle W of the first write,
       every thread must offer in each W, nothing may be taken in the
       drain, and every commit must name an index in its thread's queue of
       the mode in which it was taken
   * - ``tb_tr16_apb_reset``
     - every word of the register map and some past it read after reset,
       back-to-back transfers with each read right behind its write,
       transfers set up in the last cycle of resets of one, two and three
       cycles, and transfers held through such resets from their setup or
       access phase, each against the register values of
       ``doc/interface.rst`` and with written values in the registers
       before each reset. The bus monitor must see no transfer dropped or
       changed before ``pready``
   * - ``tb_commit_kill_older``
     - the commit-kill image in the mode and policy of the make call: each
       mispredicted branch on a missing load resolves while the 30
       micro-ops between them commit from the head. At least 10 branch
       kills must find an older micro-op ready at the head, 8 of them after
       a cycle that committed six with the thread, and each kill's older
       micro-ops must be the thread's next commits, in order and once
       each, followed by the redirect target
   * - ``tb_commit_kill_other``
     - the same image in four threads with interrupts, the odd threads
       slid by a divide before each load. At least 10 branch kills and 4
       exception or interrupt flushes must fall in a cycle in which
       another thread commits six
   * - ``tb_commit_kill_flush``
     - two threads in held rounds. Thread 1 traps on an ECALL at its head
       while thread 0 commits the run behind its own load, in at least 10
       of 12 rounds
   * - ``tb_commit_kill_adjacent``, ``_smt4``
     - held rounds of threads 0 and 1, in two threads and in four, whose
       mispredicts are killed a cycle apart, each thread first in turn,
       both with an older micro-op ready at the head. At least 8 such
       pairs must be counted
   * - ``tb_kill_issue_port``
     - the commit-kill image in the mode and policy of the make call. Its
       wrong path holds an ALU micro-op, a load, a store and a multiply on
       the branch's load, which the issue timing puts on their ports in
       the kill cycle. At least 10 of each must be counted, and no port may
       show a micro-op that the kill of the same cycle names
   * - ``tb_kill_issue_port_random``
     - the same port check on a random image of every class with 30%
       mispredicts, with at least 3 killed FP micro-ops due in their kill
       cycle
   * - ``tb_reset_one_cycle``
     - ``reset_stream`` in one thread with every load missing for 400
       cycles, and four resets of one cycle while the engine is full. All
       six micro-ops with destinations offered in the first cycle after
       each reset must be taken
   * - ``tb_reset_one_cycle_apb``
     - three CYCLES_LO reads whose wait state is a one-cycle reset, dropped
       by the master in it, then a CYCLES_LO read that must count from the
       first cycle after the reset
   * - ``tb_replay_pair_miss``, ``tb_replay_pair_bank``
     - ``replay_pairs`` in one thread: 40 groups whose two loads both miss,
       or both meet a bank conflict, in one cycle. REPLAY_MISS or
       REPLAY_BANK must read 80
   * - ``tb_apb_reset_ports``
     - reads of MODE (written to two threads before each reset), of
       CYCLES_LO, VERTICAL_WASTE and thread 0's COMMITTED, and of the
       unmapped 0x018 and 0x114, set up in the last reset cycle or the
       first cycle after it, held through resets of one to three cycles
       from the setup phase, and reset in the cycle in which they would
       complete. ``pready`` and ``pslverr`` are judged in every cycle and
       the data at completion
   * - ``tb_limit_ids``
     - limit rounds of thread 0 in the mode of the make call, three each at
       its reorder buffer queue, load ids, store ids and checkpoints, with
       the limits checked at the ports. Two rounds of each kind must count,
       and every other thread may lose one rename cycle to each recovery
   * - ``tb_limit_queues``
     - as ``tb_limit_ids`` at the caps of queue A (12), queue B (12), the
       memory queue (8) and the FP queue (12)
   * - ``tb_limit_reg_caps``
     - as ``tb_limit_ids`` at CAP_INT_REG of 48 and CAP_FP_REG of 40, four
       rounds each and three counted
   * - ``tb_limit_int_pool``, ``tb_limit_fp_pool``
     - one thread, six rounds at the whole free pool of integer (192) or FP
       (128) registers, four of which must count
   * - ``tb_limit_pool_smt2``
     - two threads, both running the rounds with no cap, three rounds each
       at the integer and FP pools. Each thread must reach the pool less
       what the other holds, and two rounds of each kind must count
   * - ``tb_cap_write_in_flight``
     - ``cap_write`` in one thread: every cap lowered below what the thread
       holds while it is taking, and a cap of zero. No take of the kind
       from W+2 while the thread holds the new cap
   * - ``tb_limit_last``
     - as ``tb_limit_ids`` with ``+LIMIT_LAST``, two rounds each at the
       reorder buffer queue, load ids, store ids, checkpoints and both
       register caps. The mispredicted branch is the last micro-op taken,
       so the recovery frees nothing of the kind and no take may pass the
       limit
   * - ``tb_limit_last_queues``
     - as ``tb_limit_last``, three rounds each at the caps of the memory
       queue (8) and the FP queue (12)
   * - ``tb_limit_double_smt2``, ``tb_limit_double_smt4``
     - threads 0 and 1 both run the rounds, at the register caps, the caps
       of queue A and the memory queue, their reorder buffer queues and the
       checkpoints, and their branches resolve in adjacent cycles. In four
       threads, threads 2 and 3 may lose one rename cycle to each recovery.
       Two rounds of each kind must count
   * - ``tb_ckpt_owner``
     - four threads. In each of 8 rounds thread 0 takes three ALU
       micro-ops, a held load H and a branch B on it as one group, behind a
       branch that ends the group before. A held load M, fences and a
       mispredicted branch Y on M follow, with Y's id three below B's and
       the other wrap bit. M is released four cycles after Y's take and H
       40 cycles after Y's kill, and B mispredicts in odd rounds. Threads 1
       to 3 run branches that turn over the checkpoints. Two branches whose
       lives overlap by more than four cycles must carry different
       checkpoints (below), and A1 to B must be one group in 4 rounds
   * - ``tb_reserve_iq_int``, ``_iq_mem``, ``_iq_fp``, ``_ckpt``
     - four threads, round robin. Threads 0 to 2 wait on a held load with
       120 dependents each (ALU micro-ops, loads, FP adds or branches),
       which fill queues A and B, the memory queue, the FP queue or the
       checkpoints. From cycle 250 thread 3 offers two or three independent
       micro-ops of the same kind a cycle. In the next 600 cycles it must
       rename at least 30 and never offer for more than 40 cycles in a row
       without a take. The stalled threads must keep all but eight of the
       entries or checkpoints waiting when thread 3 starts
   * - ``tb_sole_room_rr``, ``_icount``, ``_gate``
     - four threads under each policy. Threads 1 to 3 fill their reorder
       buffer queues with fences behind a divide of 1,200 cycles
       (``+DIV_CYCLES``; thread 2's is an FP divide, and thread 3's waits
       for thread 1's), while thread 0 offers two independent ALU
       micro-ops a cycle. In every cycle in which one or two offering
       threads have room for their first offer and every other offering
       thread has none, each of them must be taken, unless the other took
       six. At least 500 such cycles must be seen

The event counts that a test requires are printed on the ``events:`` lines
of its log, and a run that sees fewer fails. Which port events each count
takes is in the table below.

.. csv-table::
   :header: "plusarg", "counted event"

   "``+REQUIRE_KILL_LOADS``", "a mispredict kill of a thread whose load, younger than the branch, issued in the cycle before the kill"
   "``+REQUIRE_TAG_REUSE``", "a destination tag of a micro-op issued in the three cycles before its kill, seen on a later issue of a live micro-op within 300 cycles"
   "``+REQUIRE_KILL_SELECT``", "a mispredict kill of a thread whose load, younger than the branch, was due for select in the kill cycle by the issue timing of its producers (an upper bound, because the port may be busy)"
   "``+REQUIRE_TAG_REUSE_SOON``", "as ``+REQUIRE_TAG_REUSE``, within 32 cycles"
   "``+REQUIRE_FLUSH_REPORT``", "an exception trap in the cycle after ``cm`` reported a micro-op of its thread"
   "``+REQUIRE_IRQ_REPORT``", "an interrupt whose kill cycle, or the cycle before it, reports micro-ops of its thread"
   "``+REQUIRE_REFETCH_RELEASE``", "a refetch whose thread released a store in its kill cycle or in one of the two cycles before it"
   "``+REQUIRE_CASES``", "a round, or in the wakeup scenarios a consumer at a named offset, in which the case of the scenario was reached, as the test table gives it"
   "``+REQUIRE_OLDER_READY``", "a mispredict kill of a thread whose oldest micro-op in flight completed at least two cycles before the kill cycle"
   "``+REQUIRE_OLDER_AFTER_SIX``", "as ``+REQUIRE_OLDER_READY``, with the kill cycle's ``cm`` holding six micro-ops, the thread's among them"
   "``+REQUIRE_OTHER_SIX_BRANCH``", "a mispredict kill of one thread with six micro-ops of another thread on ``cm`` in the cycle after it"
   "``+REQUIRE_OTHER_SIX_FLUSH``, ``_TRAP``, ``_IRQ``", "as ``+REQUIRE_OTHER_SIX_BRANCH`` for a full-flush kill with an exception or interrupt trap record, an exception alone, or an interrupt alone"
   "``+REQUIRE_ADJACENT``", "mispredict kills of two threads in adjacent cycles, each with an older micro-op ready at the head in its kill cycle"
   "``+REQUIRE_DUE_IN_KILL``", "killed micro-ops taken at least six cycles before and due on their port in the kill cycle by the issue timing of their producers, counted for ALU and branch, load, store and port 1 each (an upper bound, as for ``+REQUIRE_KILL_SELECT``)"
   "``+REQUIRE_DUE_FP``", "as ``+REQUIRE_DUE_IN_KILL`` for FP micro-ops"

The sharing scenarios (``ckpt_owner``, ``reserve_share`` and
``sole_room``) judge two rules at the ports in every cycle. A branch with
``needs_ckpt`` lives from its take to its resolution on bus 0 or 2 or its
kill, and its checkpoint is known from its first issue. Two branches of any
threads whose lives overlap by more than four cycles, which leaves room for
the rename stages at either end, must carry different checkpoints. For the
rename positions, a thread has no room when the tracker holds a full
reorder buffer queue for it and it has had no commit reported or kill for
three cycles, because its count is then exact. Its room is not judged in
the three cycles after its queue was last full, because the specification
gives no cycle in which an entry freed by a commit can be taken again. It
has room when its first
offer is a fence and its queue is not full, or when its first offer is an
ALU micro-op, it has at least 12 free entries, all threads together hold at
most 16 unissued queue entries, and the integer pool keeps twelve registers
per thread beside what is in flight. Any other thread is unknown, and a
cycle with an unknown offering thread is not judged.

A copy of the RTL whose checkpoint store also frees the next id on every
correct resolution fails ``tb_ckpt_owner`` (cycle 181) and
``tb_reserve_ckpt`` (cycle 862) at the checkpoint rule in both builds at
seed 1, before any bound checker fires.

Random images start by writing every integer and FP register. Register x31
holds the base of an 8 KiB data area at 0x30000 and x30 the link of JALR
pairs, so neither is written by the body. Branches and jumps only go
forward, so an image always reaches its exit call.

Independent streams (``+STREAM``) have no register dependence in the body.
Sources read x1 to x9 and f0 to f9, which only the prologue writes. Loads
read the first kilobyte of the data area and stores write the second, so
there are no order violations. ``+BRANCH_PCT`` sets the share of
conditional branches, each with an offset of 4. The rest is 30% ALU, 5%
multiply, 5% integer to FP, 25% load, 10% store and 25% FP, which uses all
nine ports and no divider.

With ``+SWITCH_AT=n`` the testbench writes MODE to one thread n cycles into
the traffic, writes MODE again while STATUS.busy is set and expects
``pslverr`` with MODE unchanged, and checks that nothing is taken from the
cycle after the first write to the last STATUS read that showed busy. After
``+SWITCH_HOLD`` cycles it switches back. Inactive threads keep offering,
and must not be taken.

With ``+MODE_STEPS`` (thread counts, such as ``4,1,2,4``) the testbench
writes each mode in turn while all four front ends offer. The engine starts
in ``+MODE_START``, written before traffic, or in one-thread mode from reset,
where only POLICY is written. The first write completes ``+EARLY_OFFSET``
cycles into the first offers, and the others ``+SWITCH_HOLD`` cycles apart
(0 writes each one right after the STATUS read that ends the drain before).
Takes up to the write's access cycle W are of the old mode and later takes
of the new one, and a take of a thread that the mode does not run fails.
The drain empties every queue before the switch, so a commit is of the new
mode once a take after W has been seen in an earlier cycle, and its index
must lie in its thread's queue of that mode.

With ``+APB_RESET_CHECKS`` the register block is checked before traffic
starts (``tb_tr16_apb_reset``). The expected value of every transfer comes
from a model of the registers, reset with the engine, and from the
testbench's own count of cycles and of cycles without an issue since the
last reset, sampled in the transfer's decode cycle (its setup cycle, or the
last reset cycle for a transfer set up or held in reset). Data and
``pslverr`` are judged only in the cycle with ``pready``, so any number of
wait states passes. A bus monitor fails a transfer that the master drops or
changes before ``pready``, an access phase without a setup phase, and
``pready`` high in a reset cycle, and it counts wait states and
back-to-back transfers.

With ``+KILL_COMMIT_CHECKS`` a monitor follows every micro-op in flight
from its take to its commit or kill. It takes completions from the
writeback buses and ``st_done``, and treats a micro-op that needs no port,
or that came with a front-end exception, as complete four cycles after its
take. A micro-op counts as ready at the head only from two cycles after it
completed, because the specification gives no earlier commit cycle. The
monitor fails a ``cm`` report with a valid slot after an empty one, with
more than two threads, or with a thread in two runs of slots, and a report
whose ids are not the thread's oldest in flight in order. After a
mispredict kill the micro-ops still in flight, all older than the branch or
the branch itself, must be the thread's next commits, and the commit after
them must carry the redirect PC. It also fails an issue port whose valid
micro-op the kill of the same cycle names.

The commit-kill image (``+SCENARIO=commit_kill``) repeats 24 episodes per
thread: a load that misses, 30 independent ALU micro-ops, and a branch on
the load that the front end always mispredicts. Every third episode puts a
resumed ECALL in the middle of the run. The wrong path starts with an ALU
micro-op, an ALU micro-op, a load, a store and a multiply on the branch's
load, and ends in fences. The scenarios ``commit_kill_pair`` and
``commit_kill_flush`` hold the fills of threads 0 and 1, whose episodes
have runs of 40 and no ECALL, and release them in 12 rounds. The first
lands their branch kills a cycle apart and the second makes thread 1 trap
on an ECALL right behind its load while thread 0 commits its run. Threads
2 and 3 run the commit-kill image without the divides.

With ``+APB_RESET_PORTS`` (``tb_apb_reset_ports``) a second monitor judges
the APB outputs in every cycle from the transfer on the bus. ``pready`` and
``pslverr`` must be low in every reset cycle and in a transfer's decode
cycle, ``pready`` must be high exactly one cycle after the decode (two for
a read at 0x100 or above), and ``pslverr`` must never be high without
``pready``. The data of each transfer is judged at completion as in
``tb_tr16_apb_reset``. The specification gives no value for ``prdata``
outside the completion cycle, so reset cycles with ``prdata`` other than
zero are counted and printed, not failed.

The commit-log comparison of ``make spike`` runs each program through the
engine with ``+COMMITLOG=<prefix>``, one log per thread, and compares every
log with QEMU's.

Unit tests
~~~~~~~~~~

The unit tests are in ``dv/tests/unit.list``, one or more rows for each
unit testbench in ``dv/unit``. Rows ending in ``_pnr_cfg`` build the unit
with ``KV_CFG_PNR`` and rows ending in ``_formal_cfg`` with
``KV_CFG_FORMAL``. The testbenches of register read and the flush
controller decide kills with ``tb_kill_pkg`` and the scheduler testbenches
with ``tb_sched_pkg``, so none of them follows ``kv_pkg``. The thread
select, checkpoint store and free list testbenches take their clock,
watchdog, interface instances and unit instances from
``dv/unit/common/tb_rename_path_units.svh``, and each picks its units with
a define before the include.

The free list testbench models the owner register as a tag state of its
own between the take and the in-flight bit. Its traffic keeps to what the
pipeline guarantees: no take for a thread killed in the take cycle, no
commit earlier than two cycles after the take, and a mispredicted branch at
least two cycles older than its kill. Every cycle it checks that a regain
comes only after a kill of the thread and never exceeds the tags that kill
freed, and that the next cycle's pre-pick queue holds at least what was
left after the take plus the regains. In a directed case thread 0 holds all
but six free integer registers, and thread 1 takes the last six pre-picked
tags in the cycle of thread 0's mispredict, which frees 148 tags in all
eight banks. The case expects a regain of six in R+2 and six tags taken in
R+3.

The checkpoint store testbench sends each reservation a cycle after its
grant and grants only offered ids that it did not grant in the previous
cycle. It checks the order of the offers, their number (every free id up to
four, less those freed by a kill compare in the last cycle) and the regain.
A directed case fills every checkpoint, restores one of thread 0 and
expects the regain and that checkpoint as the only offer in R+2, then a
grant that reaches the table.

``tb_thread_select_ckpt`` joins thread select and the checkpoint store.
Its lap case (``thread_select_ckpt_lap``) takes a five micro-op group of
thread 0 ending in a branch, then a second branch whose index is three
below the first branch's with the other wrap bit, as when the group's
older micro-ops have committed and the queue has filled behind the
branch. The reservation must name the branch's own index. The second
branch's restore must leave the first branch's checkpoint used, and while
thread 1 takes a branch a cycle that checkpoint must be neither offered
nor granted. The first branch must still hold it at its own restore. A
copy of the RTL whose reservation names the group's first index fails the
case in both builds.

The reorder buffer testbench stands in for the flush controller. Its
model holds a thread's commit in the cycle after a head event or a
mispredict that the kill of that cycle leaves, which is the rule of the
reorder buffer's restore register, and not in the cycle of the kill that
the testbench drives. Where a directed case holds a kill back by a cycle,
the thread commits up to the branch in the kill cycle. The register read
testbench expects the issue ports without the kill mask of the issue
cycle, which ``kv_engine`` applies, and the issue events with it. The
register block testbench masks ``pready``, ``pslverr`` and ``prdata``
with the reset as ``kv_engine`` does, so its checks in reset are those of
the engine's ports. ``kv_engine_chk`` checks the engine's own masks at the
top level: no issue port shows a killed micro-op, no thread commits in its
restore cycle, and the reorder buffer's restore register equals the kill.

The scheduler cluster testbench (``sched_cluster``) writes a dependent
into queue A around its producer's wakeup and checks the cycle in which it
is selected against a model of the queue timing, for the cases of the
table in ``doc/microarchitecture.rst`` (Schedulers and wakeup, Ready table
and write port): an ALU producer with the dependent in DS from one cycle
before the wakeup to three after it, a load that hits with the dependent
around its speculative wakeup, and a load that misses with the dependent
around the late bus.

The memory queue testbench (``mem_sched``) models the replay controller's
miss and bank counts per thread and cycle, which reach two when both load
ports give one thread the same status. ``mem_sched_paired_status`` builds
that case eight times for each status, with a dependent load on each load,
and expects two counted per group.

The rename cluster testbench (``rename_cluster``) drives the ports of
``kv_rename_cluster`` with the real dispatch beside it, because thread
select's reorder buffer and register checks read dispatch's counts and
regains. Its own interfaces replace the common include, whose interfaces
of the rename path are inside the cluster here. A model of the map, kept
from the renamed destinations on ``kv_ds_if``, checks every renamed source
and old destination tag, and every cycle the map must hold exactly the
model's entry for each thread and register. Each branch group stores the
model's map and its count of live tags, and a restore reloads them. Nothing
commits, so a tag is live from its rename until a restore discards it. The
cases are these:

- Restore, three times with every thread active (four, or two in the
  reduced build). Every thread renames while thread 0 runs down a wrong path of branch
  groups behind its branch, and the kill falls on a branch group of thread
  0 in RN1. No killed micro-op may leave rename after the kill cycle, and
  after idle cycles the free counts of both classes must equal the free
  registers less the live tags, and every checkpoint must be free.
- Regain of the pool, in one-thread mode. Thread 0 takes integer tags
  behind its branch until its takes stop, which must leave it holding the
  whole free pool. The restore must let its first correct-path micro-op,
  which needs a tag, be taken at R+2.
- Regain of the cap, with every thread active, an integer cap of 24 and
  thread 0 gated by an outstanding miss under ICOUNT with gating. The
  other threads offer again from the kill cycle, and thread 0 must still
  take at R+2.

A copy of the RTL with the kill mask removed from thread select's RN1
slots and from rename's RN1 stage fails the restore case, and so does one
with the mask removed from both the reservation flops of thread select and
the store, one whose FP restore mask is zero, and one whose dispatch
regain of integer registers is zero (the cap case). A copy whose free list
regain is zero fails the pool case.

``ctrl_apb_wrap`` loads every counter of the register block a few events
short of 2^32 with ``force`` and ``release`` after reset, and runs random
events through the wrap of each. It then reads every counter with its wait
state in the cycle at the end of which its register wraps, so that the read
returns the wrapped sum of the register and the events it still holds. The
cycle count is taken through the wrap of its low half, and CYCLES_HI must
show the carry.

``ctrl_apb`` predicts ``pready`` in every cycle from the decode flag, which
reset clears, and from the direction and address of the transfer, so every
counter read must take exactly one wait state and every other transfer
none. It sets up reads, writes and refused transfers in the last reset
cycle, and holds writes and counter reads through resets of one to three
cycles, in their access phase or their wait state. Each must complete one
cycle after its decode in the first cycle after reset, or two for a counter
read, with the data or error of the block after reset. Register reads set
up in a reset of one cycle and dropped after it must leave ``prdata`` at
zero. Other sequences run
back-to-back transfers of every kind and read every counter of every
thread with events running. In the last one a small model of the engine
drives idle. It takes a group in the cycle in which a MODE write
completes, holds it in the reorder buffer from four cycles later, and
drives idle from a flop. The testbench fails any repartition while a group
is in flight. ``ctrl_apb_reset``, ``ctrl_apb_back_to_back`` and
``ctrl_apb_mode_take`` run the reset, back-to-back and mode-write sequences
alone after a plain reset.

Both checks were shown to fail on copies of the RTL outside the
repository (``make test ONLY=ctrl_apb JOBS=1`` in the copy):

- With the decode loaded only in cycles with ``penable`` low and no
  decode-valid flag, a read set up in reset completes in the first cycle
  after it. The first error is ``read 000 set up in reset: 1 access cycles
  after reset``, and a CYCLES_LO read set up in reset returns zero with no
  error (``CYCLES_LO read set up in reset: 00000000``).
- With ``DRAIN_CYCLES`` at 3, so that idle is trusted from W+4, the drain
  repartitions while the group of W is in the reorder buffer
  (``repartition with the group taken in cycle 23233 still in flight``).

Running the tests
~~~~~~~~~~~~~~~~~

``make test`` runs both lists and ends with ``N passed, N failed``. A test
passes only with exit status 0 and a ``TEST PASSED`` line (Results). The knobs are:

.. csv-table::
   :header: "variable", "default", "effect"

   "``MODE``", "``smt1``", "passed as ``+MODE`` to every top-level test"
   "``POLICY``", "``rr``", "passed as ``+POLICY`` to every top-level test"
   "``SEED``", "1", "seeds the simulator's random numbers and the random start state of every test, unit tests included"
   "``JOBS``", "the number of cores", "tests run at once"
   "``ONLY``", "empty", "runs only the tests whose names contain it"
   "``TEST_LISTS``", "``dv/tests/unit.list dv/tests/top.list``", "the lists to run"

Unit tests take neither mode nor policy. The testbench reads both with
``$value$plusargs``, which returns the first match on the command line, and
``make test`` puts them after the plusargs of the test's own line, so a
mode or policy named in a list line overrides make's. Results counts the
entries that do. A line can also fix its simulator seed with ``@seed=N``,
which then replaces ``SEED`` for that test. Tests named in
``dv/tests/known_issues.list`` run and are reported without failing the
target.

A subset is run under one pair of settings with, for example::

   make test ONLY=tb_corner SEED=11 MODE=smt4 POLICY=icount JOBS=2

Mutants
-------

``make mutants`` applies every row of ``dv/mutants/mutants.tsv`` to a copy
of the RTL and runs the row's test, and ``dv/mutants/README.rst`` keeps the
table's history. A mutant that survives its test and is listed in
``dv/mutants/equivalent.tsv`` is proved equal to the RTL: the mutant copy
is synthesized with the module of the row as top at the product clock, and
the equivalence checker compares the netlist with a reference written from
the product RTL (``tools/README.rst``). Only a pass counts, and a proof
that cannot run or ends without an answer leaves the row a survivor.

Gate-level runs
---------------

``make gls`` runs the synthesized netlist of the reduced build
(``make pnr-synth``) with the PDK's cell models and every flop starting
unknown. ``tb_xstart`` holds reset for four cycles with idle inputs and
fails unless ``fe_take``, every issue, kill, commit, store release, trap and
redirect valid, ``pready`` and ``pslverr`` are known from the second reset
cycle on, then reads ID and writes and reads POLICY in the first cycles
after reset. The netlist then runs ``tb_qsort`` with the reference model.
``GLS_TEST`` names another top-level test and ``GLS_NETLIST`` another
netlist. Its results are recorded in ``doc/implementation.rst``
(Results).

Measurements
------------

Every test prints, from the ports:

- micro-ops taken per cycle (from ``fe_take``) and committed per cycle,
  from the end of configuration to the last trap, and the cycles that took
  six micro-ops
- replays, as issues of a reorder buffer id more than once, and those whose
  micro-op is not in the register dependence chain of a load with a miss
  or bank conflict status
- for each thread, the cycles from a mispredicted resolution to the first
  correct-path take (mean and maximum).

With ``+CHECK_RECOVERY`` the testbench also checks that when two threads
are redirected after mispredicts in one cycle, both are taken two cycles
after their resolutions, and it counts the cycles in which a third thread
traps at the same time and the restores overtaken by an older branch of the
same thread in the next cycle.

The replay count mirrors reorder buffer ids from the takes. We assume that
ids count up through the thread's own slice of the buffer (index t x size
onwards), and the count of commits that disagree is printed. A disagreement
renumbers the mirror from the committed id.

Counters and targets
~~~~~~~~~~~~~~~~~~~~

With ``+COUNTERS`` the testbench clears the counters before traffic, starts
its own counts in the second cycle after the clear write, and reads every
counter register at the end of the test. It prints them as a table (lines
that start with ``perf:``) next to its own counts and checks:

- RENAMED, ISSUED, COMMITTED and ISSUE_USED equal the counts at the ports
- CYCLES, HORIZONTAL_WASTE and VERTICAL_WASTE equal the port count up to
  the read cycle or the cycle before it
- REPLAY_MISS and REPLAY_BANK are at most the thread's miss and bank
  conflict statuses
- the stall counters of a thread add up to at most the cycles in which it
  had micro-ops offered and not taken, and STALL_GATED stays zero outside
  the gating policy.

The targets are checked by plusargs, and a missed target fails the test.

.. csv-table::
   :header: "plusarg", "measurement"

   "``+RATE_CYCLES``, ``+TARGET_RENAME``", "micro-ops taken per cycle over a window that starts ``+RATE_START`` cycles into the traffic, with the branch share of the takes and the best rate that share allows"
   "``+TARGET_RECOVERY``", "every first correct-path take in R+2, and at most one lost rename cycle for every other thread in R+1 to R+4"
   "``+TARGET_COMMIT``", "commits per cycle while every active thread is running"
   "``+TARGET_REPLAY``", "no replay outside a missing load's chain"
   "``+TARGET_GAP``", "the longest run of cycles without a commit, per thread"
   "``+TARGET_LOSS``", "at most one lost rename cycle in R+1 to R+4 for every thread outside ``+BOUND_THREADS``"

Another thread loses a rename cycle when it offers micro-ops, gets none,
and fewer than two threads or six micro-ops are taken in that cycle. Threads
with a redirect of their own near the recovery are left out.

The long runs are in ``dv/tests/perf.list``. ``perf_counters`` takes the
mode, the policy and ``+MISS_PCT`` from the command line. The target tests
fix their mode and miss rate, and only ``perf_gate_progress`` fixes its
policy. ``perf_rename_rate_br5`` runs the stream of
``perf_rename_rate`` with a branch in five micro-ops (``+BRANCH_PCT=20``)
against the same target of 5.4. The best possible rate of the testbench's
formula treats every micro-op as ending its thread's take with the same
probability, which the stream does not quite do, so a measured rate can
exceed it. The figures are in ``doc/results.rst``.

Cover points
------------

The cover points are covergroups in ``dv/tb/tb_cover.sv``, which ``make
coverage`` adds to the top-level build and binds into ``tb``. Verilator
counts them with user coverage. The file is not in ``dv/tb/tb.f``, because
four of its covergroups read internal signals that a netlist run of the
same testbench does not have, so ``make test`` does not compile it. Every bin must
be hit by a passing test or be listed, with its reason, in
``dv/coverage/unhit_bins.list``, or the target fails. Verilator ignores
``binsof`` and takes plain crosses only, so every cross below is the full
product of its two coverpoints.

We sample at each rising clock edge, from the values of the cycle that
ends, as the models do. Most points are taken from the ports and from the
testbench's own models. Four covergroups need state that the ports do not
show, and read the signals named in the table.

.. list-table::
   :header-rows: 1

   * - covergroup
     - bins
     - sampled from
   * - ``mode_policy_cg``
     - each mode crossed with each policy, in a cycle that takes a
       micro-op
     - ``tb.mode`` and ``tb.policy``, as the testbench wrote them, and
       ``fe_take``
   * - ``stall_cg``
     - each of the eleven stall causes crossed with each thread
     - ``stall_pick`` of ``u_perf_if.stall_source`` and ``renamed``, the
       counters' event input, because the ports show only the sums read at
       the end of a test
   * - ``recovery_cg``
     - each redirect cause (mispredict, exception, memory-order violation,
       interrupt) crossed with the number of threads redirected in the same
       cycle (one, two, three or more)
     - ``fe_redirect``
   * - ``combo_cg``
     - mispredicts in two threads with an exception in a third; a
       mispredict with an exception, an order violation or an interrupt
       of another thread; an exception, order violation or interrupt of a
       thread that wins over its own mispredict resolved in the same
       cycle; two mispredicts of one thread on both branch buses; a
       younger restore overtaken by an older one in the next cycle
     - ``fe_redirect``, ``trap``, writeback buses 0 and 2, and the
       overtaken-restore count of the testbench's monitor
   * - ``cancel_cg``
     - a load cancel with a dependent's dependent in flight; a cancel in
       the cycle in which a ready entry of an integer queue would be
       selected; a cancel that returns a selected entry to waiting
     - the replay tracker for the first; ``u_bypass_if.cancel_mask`` and
       ``valid_q``, ``issued_q``, ``all_ready``, ``cancel_hit`` and
       ``issued_cancel`` of both integer queues for the others, because
       select is not seen at the ports
   * - ``queue_full_cg``
     - each issue queue full of one thread's entries in one-thread mode,
       and held by one thread up to the other threads' reserves in two and
       four-thread mode
     - ``occ`` of the four queue interfaces and ``u_cfg_if.mode``, because
       queue occupancy is internal
   * - ``miss_hold_cg``
     - the registers of each class that a thread holds while
       ``miss_pending`` is set and another thread is active, as a share of
       the most it can hold: under half, half to 90% and 90% or more. The
       most is the pool (192 integer or 128 FP registers) less six for each
       other active thread, or the thread's reorder buffer queue where that
       is smaller (128 entries in two-thread mode, 64 in four)
     - ``miss_pending`` and ``u_credit_if.int_inflight`` and
       ``fp_inflight``, because the registers a thread holds are internal
   * - ``mode_switch_cg``
     - accepted MODE writes from one to two and one to four threads while
       idle, and from four to one, one to four, two to one and one to two
       threads in mid-traffic
     - the APB port
   * - ``apb_error_cg``
     - every ``pslverr`` case of the product configuration: read of an
       unmapped address, write to an unmapped address, write to a
       read-only register, MODE value 3, MODE write during a drain, POLICY
       value 3
     - the APB port

A MODE value of 2 is refused only in the two-thread place-and-route
configuration, which the top-level testbench does not build. The unit
testbench of the register block checks it there (``ctrl_apb_pnr_cfg``).

Results
-------

These are the runs on the present RTL, that of commit e003867, which
commits up to 1731dc6 leave unchanged. The mode, policy and seed columns
give the settings of the make call. Every full run of both lists holds 183
tests.

.. csv-table:: Runs on the present RTL
   :header: "target", "mode", "policy", "seed", "commit", "passed", "failed", "known issues"

   "``make lint`` (``.ci/run``)", "-", "-", "-", "1731dc6", "passed", "0", "none"
   "``make test``, both lists (``.ci/run``)", "``smt1``", "``rr``", "1", "1731dc6", "183", "0", "none"
   "``make spike-all`` (``.ci/run``), three programs on one and four threads", "``smt1`` and ``smt4``", "``rr``", "1", "1731dc6", "6 targets, every commit log matched", "0", "none"
   "``make elab`` (``.ci/run``)", "-", "-", "-", "1731dc6", "passed", "0", "none"
   "``make formal`` (``.ci/run``)", "-", "-", "-", "1731dc6", "7 of 7 proofs", "0", "none"
   "``make mutants`` (``.ci/run``)", "the entry's own, else ``smt1``", "the entry's own, else ``rr``", "1", "1731dc6", "33 rows, 31 killed and 2 proved equivalent", "0 survived", "none"
   "``make coverage`` (``.ci/run``)", "``smt1``", "``rr``", "1", "1731dc6", "lines 98.0%, branches 96.6%, 133 of 137 cover bins with 4 listed as unhit", "0", "none"
   "``make test``, both lists", "``smt4``", "``icount``", "11", "1731dc6", "183", "0", "none"
   "``make test``, both lists", "``smt2``", "``icount_gate``", "11", "1731dc6", "183", "0", "none"
   "``make test``, both lists", "``smt1``", "``icount``", "11", "1731dc6", "183", "0", "none"
   "``make test``, both lists, stopped for time", "``smt1``", "``rr``", "11", "e003867", "42 of 183", "0", "none"
   "``make test``, both lists, stopped for time", "``smt2``", "``rr``", "11", "e003867", "42 of 183", "0", "none"
   "``make test``, both lists, stopped for time", "``smt4``", "``rr``", "11", "e003867", "42 of 183", "0", "none"
   "``make gls`` (``tb_xstart``, ``tb_qsort``), run by ``make pnr``", "``smt1``", "``rr``", "1", "1731dc6", "2", "0", "none"

Of the nine mode and policy pairs at seed 11, three ran in full on this
RTL (``smt4`` with ICOUNT, ``smt2`` with ICOUNT and gating, ``smt1`` with
ICOUNT), one after another on the machine after ``make pnr`` had ended,
in 36, 26 and 28 minutes. The three round-robin pairs were stopped after
42 tests each, and ``smt2`` with ICOUNT, ``smt1`` and ``smt4`` with
ICOUNT and gating, and ``make perf`` were not run on this RTL. An earlier
``.ci/run`` of the same RTL, on a machine loaded by two other runs, failed
``tb_intmix_miss`` on the test runner's wall-clock limit of 1,800 s and
was stopped. It passed in the run above, in 1,541.6 s, with ``make pnr``
running beside it.

Runs on the RTL of commit 5c68aaa (commits a637f6b and 522019c hold the
same RTL). The thread select runs were made on the same RTL with the
testbench of commit 9254dbe, before the checkpoint owner check was
mended.

.. csv-table:: Runs on the RTL of commit 5c68aaa
   :header: "target", "mode", "policy", "seed", "commit", "passed", "failed", "known issues"

   "``make test``, both lists", "``smt1``", "``rr``", "1", "5c68aaa RTL, 9254dbe testbench", "183", "0", "none"
   "``make test``, both lists", "``smt4``", "``icount``", "11", "5c68aaa RTL, 9254dbe testbench", "183", "0", "none"
   "``make perf`` (``doc/results.rst``)", "the entry's own", "``rr``", "1", "5c68aaa RTL, 9254dbe testbench", "7", "0", "none"
   "``make perf PERF_ONLY=perf_recovery``", "the entry's own", "``icount``", "1", "5c68aaa RTL, 9254dbe testbench", "2", "0", "none"
   "``make perf PERF_ONLY=perf_recovery``", "the entry's own", "``icount_gate``", "1", "a637f6b", "2", "0", "none"
   "``make lint`` (``.ci/run``)", "-", "-", "-", "a637f6b", "passed", "0", "none"
   "``make test``, both lists (``.ci/run``)", "``smt1``", "``rr``", "1", "a637f6b", "183", "0", "none"
   "``make spike-all`` (``.ci/run``), three programs on one and four threads", "``smt1`` and ``smt4``", "``rr``", "1", "a637f6b", "6 targets, every commit log matched", "0", "none"
   "``make elab`` (``.ci/run``)", "-", "-", "-", "a637f6b", "passed", "0", "none"
   "``make formal`` (``.ci/run``)", "-", "-", "-", "a637f6b", "7 of 7 proofs", "0", "none"
   "``make mutants`` (``.ci/run``)", "the entry's own, else ``smt1``", "the entry's own, else ``rr``", "1", "a637f6b", "33 rows, 31 killed and 2 proved equivalent", "0 survived", "none"
   "``make coverage`` (``.ci/run``), top-level list", "``smt1``", "``rr``", "1", "a637f6b", "every test, lines 97.5%, branches 96.3%, 133 of 137 bins hit", "0", "failed: one hit bin still listed as unhit"
   "``make coverage``, top-level list, same clone", "``smt1``", "``rr``", "1", "522019c", "passed, same figures, 4 bins listed as unhit", "0", "none"

Earlier runs, on the RTL of commit 8a6ae9b. Commits 47ae0cb and 3edbd26
hold that RTL and change only the testbench's rename position scenario
and documents. The two checkpoint owner tests failed in the coverage
build of the first CI run below, and the CI run was made again with them
listed as known issues. They pass in that build with the testbench of
commit 7be3005 and are no longer listed.

.. csv-table:: Runs on the RTL of commit 8a6ae9b
   :header: "target", "mode", "policy", "seed", "commit", "passed", "failed", "known issues"

   "``make test``, both lists", "``smt4``", "``icount``", "11", "47ae0cb", "183", "0", "none"
   "``make perf`` (``doc/results.rst``)", "the entry's own", "``rr``", "1", "8a6ae9b", "7", "0", "none"
   "``make perf PERF_ONLY=perf_recovery``", "the entry's own", "``icount``", "1", "8a6ae9b", "2", "0", "none"
   "``make perf PERF_ONLY=perf_recovery``", "the entry's own", "``icount_gate``", "1", "8a6ae9b", "2", "0", "none"
   "``make mutants ROWS=M24,M30,M32,M42,M45,M50,M55,M56``", "the entry's own, else ``smt1``", "the entry's own, else ``rr``", "1", "8a6ae9b", "6 killed, 2 proved equivalent", "0 survived", "none"
   "``make lint`` (``.ci/run``)", "-", "-", "-", "3edbd26", "passed", "0", "none"
   "``make test``, both lists (``.ci/run``)", "``smt1``", "``rr``", "1", "3edbd26", "183", "0", "none"
   "``make spike-all`` (``.ci/run``), three programs on one and four threads", "``smt1`` and ``smt4``", "``rr``", "1", "3edbd26", "6 targets, every commit log matched", "0", "none"
   "``make elab`` (``.ci/run``)", "-", "-", "-", "3edbd26", "passed", "0", "none"
   "``make formal`` (``.ci/run``)", "-", "-", "-", "3edbd26", "7 of 7 proofs", "0", "none"
   "``make mutants`` (``.ci/run``)", "the entry's own, else ``smt1``", "the entry's own, else ``rr``", "1", "3edbd26", "34 rows, 31 killed and 3 proved equivalent", "0 survived", "none"
   "``make coverage`` (``.ci/run``), top-level list", "``smt1``", "``rr``", "1", "3edbd26", "lines 97.4%, branches 96.2%, 132 of 137 bins hit and the other 5 listed", "2, ``tb_ckpt_owner`` and ``tb_reserve_ckpt``", "none"
   "``.ci/run``, every step, with the two checkpoint owner tests listed", "as above", "as above", "1", "b400d47", "passed, coverage lines 97.4% and branches 96.2%", "0", "2, in the coverage build"
   "``make test``, the two checkpoint owner tests", "the entries' own", "the entries' own", "2 to 10 and 12 to 15", "b400d47", "28", "0", "none"
   "``scripts/coverage.py dv/tests/top.list --only``, the two checkpoint owner tests", "the entries' own", "the entries' own", "1", "35704e6", "2", "0", "none"
   "``make test``, the two checkpoint owner tests", "the entries' own", "the entries' own", "1 to 5", "35704e6", "10", "0", "none"
   "``make test``, top-level list", "``smt1``", "``rr``", "1", "35704e6", "103", "0", "none"

Many entries of the lists fix their own mode, and some their policy, on
their list line. They run in those settings whatever the command line
gives, because the line's plusargs come first:

- ``dv/tests/top.list`` has 103 entries. 34 follow both settings of make,
  47 fix the mode and follow the policy (11 in ``smt1``, 15 in ``smt2``,
  21 in ``smt4``), and 22 fix both (table below).
- ``dv/tests/perf.list`` has 7 entries. ``perf_counters`` follows both
  settings, five fix the mode and follow the policy, and
  ``perf_gate_progress`` fixes ``smt4`` with ``icount_gate``.
- The 80 entries of ``dv/tests/unit.list`` take neither setting.

.. csv-table:: Top-level entries that fix both mode and policy
   :header: "mode", "policy", "tests"

   "``smt1``", "``rr``", "``tb_ckpt_full_restore``, ``tb_reset_one_cycle``"
   "``smt1``", "``icount_gate``", "``tb_smt1_gate_random``"
   "``smt2``", "``rr``", "``tb_smt2_rr_random``"
   "``smt2``", "``icount``", "``tb_corner_hold_regs``, ``tb_smt2_icount_random``, ``tb_smt2_programs``"
   "``smt2``", "``icount_gate``", "``tb_smt2_gate_random``"
   "``smt4``", "``rr``", "``tb_apb``, ``tb_reserve_ckpt``, ``tb_reserve_iq_fp``, ``tb_reserve_iq_int``, ``tb_reserve_iq_mem``, ``tb_smt4_rr_random``, ``tb_sole_room_rr``"
   "``smt4``", "``icount``", "``tb_mode_switch``, ``tb_recovery_short_icount``, ``tb_smt4_icount_random``, ``tb_sole_room_icount``"
   "``smt4``", "``icount_gate``", "``tb_smt4_gate_random``, ``tb_smt4_programs``, ``tb_sole_room_gate``"

A test passes with exit status 0 and a ``TEST PASSED`` line. Every
top-level test prints its own name on that line. Most unit benches print
their own label instead (``ctrl_apb`` for ``ctrl_apb_pnr_cfg``), and the
runner accepts any ``TEST PASSED`` line from them. A checker bound in the
engine that fires prints an error and makes the simulator exit with 1, so
the test fails even though the testbench may still print its ``TEST
PASSED`` line.

Not run
~~~~~~~

- The lists were not run on this RTL in the other seven mode and policy
  pairs, nor at other seeds.
- ``make spike PROG=sw/qsort.elf THREADS=4`` ran only as one of the
  targets of ``make spike-all``.
- The top-level tests have no coverage run in the reduced configuration.

Limits of the testbench
-----------------------

The testbench does not check:

- the cause that each stall counter names, beyond their sum
- cap saturation, and the cap limits at the ports in tests without
  ``+CHECK_LIMITS``
- the STATUS field of active threads, which can be read as a count or as a
  mask
- more than one violation per store, because only the oldest violating
  load is reported
- the place-and-route configuration at the top level, beyond the
  gate-level run of ``tb_qsort``
- how many tags or checkpoint ids are pre-picked or offered, because
  they are internal. The scenarios of TR-9, TR-10, TR-12 and TR-13 count
  the port events that lead to their case (a thread refused at its queue
  share or its checkpoints, a reorder buffer queue full of destinations,
  six tags taken in R+1, integer destinations refused for eight cycles)
- which of two threads recovering in one cycle goes first in R+2, which
  ``doc/interface.rst`` leaves open beyond giving both slots in R+2, so
  ``tb_tr10_double`` checks only that both are taken
- cancels other than load misses in ``tb_tr11_spec_cancel``, and late
  wakeups other than fills in ``tb_tr11_late_wake``. Bank conflicts and
  divides are left to ``tb_corner_cancel`` and ``tb_issue_timing``
- the lost rename cycles of the other threads in ``tb_tr13_cap_held``,
  because they stall on their own reorder buffer queues behind their
  square roots, which the loss count of ``+TARGET_RECOVERY`` cannot tell
  from a loss
- a counter read set up in a reset of one cycle, because the
  specification does not say whether the registers still hold their
  counts in that cycle. ``tb_tr16_apb_reset`` reads the counters across
  resets of two and three cycles only
- APB wait states other than the one of a counter read, which is the only
  one the register block gives
- in the limit rounds, how many micro-ops the recovering thread takes in
  R+2 or R+3. A round checks only that the first one is taken in R+2, and
  the plan lets R+2 use a lower bound of the regain
- the integer and FP pools in two and four threads, where the reorder
  buffer queue binds first unless other threads hold registers, and
  checkpoints under a CAP_CKPT below their share
- queues A and B under ``+LIMIT_LAST``, and the ALU micro-ops and branches
  in their port counts (``+CHECK_LIMITS``)
- the reserve check of ``+CHECK_LIMITS`` in a cycle in which two threads
  take the same kind, and the reserves of the other threads under a cap,
  which no limit round reaches because every cap lies below the share

``doc/interface.rst`` does not give the cycles from take to DS, to select
or to issue. The wakeup scenarios take them from the pipeline that the
testbench already assumes: DS three cycles after the take, select from the
cycle after DS, and issue two cycles after select.

A load cancel in the exact cycle in which a dependent's dependent is
selected is not seen at the ports. The test counts the cancels that have
such a micro-op in flight, and the cover point ``cancel_cg`` reads the
select inside the engine.
