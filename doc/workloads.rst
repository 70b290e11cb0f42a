Workloads and traces
====================

The top-level tests replay the committed path of real RV64GC programs. Each program is built with ``riscv64-unknown-elf-gcc`` and run once under QEMU user mode (``qemu-riscv64``), which logs the program counter and the 32 integer registers before every instruction. A converter turns that log into a commit trace with one line per committed instruction. The trace gives the harness the branch outcomes and targets, and the value of every load.

The requirements name Spike with ``--log-commits`` as the source of the commit logs. Spike is not served by any package registry that these machines reach, so QEMU user mode from the Debian package ``qemu-user`` replaces it. The register dump that QEMU prints before instruction *n* + 1 gives the result of instruction *n*, which is how load values are recovered.

Running the flow
----------------

You build and convert every program with::

   make traces

The target compiles each program into ``build/workloads/<program>.elf`` and writes ``build/traces/<program>.trace``. It prints one line per step and stops at the first error. A missing compiler, QEMU, objdump or Python is reported as an error, never skipped. ``make test`` builds the traces before any test starts, because ``traces`` is one of the shared test prerequisites. The traces are generated files and are not kept in git.

The programs need three Debian packages: ``gcc-riscv64-unknown-elf``, ``qemu-user`` and ``binutils-riscv64-unknown-elf`` (installed with the compiler). They use their own start-up code (``dv/workloads/crt0.S``) and no C library, so ``picolibc-riscv64-unknown-elf`` is not needed by them.

To print a table of per-program counts (instructions, conditional branches and how many were taken, jumps, calls, returns, indirect transfers, loads, narrow and wide load values, fetch blocks and distinct block start PCs), run::

   python3 dv/workloads/trace_stats.py [build/traces/<program>.trace ...]

Trace format
------------

A trace is a text file with one committed instruction per line, in program order. A line holds seven fields separated by one space:

::

   pc size kind taken target is_load value

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Field
     - Content
   * - ``pc``
     - Address of the instruction, lower-case hexadecimal without a prefix or leading zeros.
   * - ``size``
     - ``2`` for a compressed instruction, ``4`` otherwise.
   * - ``kind``
     - One letter: ``N`` (not a CFI), ``B`` (conditional branch), ``J`` (direct jump without link), ``C`` (call), ``R`` (return), ``I`` (indirect jump), ``K`` (indirect call).
   * - ``taken``
     - ``1`` when the instruction transferred control. It is always ``1`` for ``J``, ``C``, ``R``, ``I`` and ``K``, and always ``0`` for ``N``.
   * - ``target``
     - The next PC when ``taken`` is ``1``, otherwise ``0``. Same hexadecimal form as ``pc``.
   * - ``is_load``
     - ``1`` for an integer load whose destination is not ``x0``, otherwise ``0``.
   * - ``value``
     - For a load, the destination register after the load, as exactly 16 hexadecimal digits. Byte, halfword and word loads appear sign- or zero-extended, as the register holds them. ``0000000000000000`` when ``is_load`` is ``0``.

The next line always starts at ``target`` when ``taken`` is ``1`` and at ``pc + size`` otherwise. The last line of every trace is the ``ecall`` that exits the program.

Kind rules
~~~~~~~~~~

The converter decodes the kind from the instruction encoding, compressed forms included. The link registers are ``ra`` (``x1``) and ``t0`` (``x5``).

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Instruction
     - Kind
     - Note
   * - ``beq``, ``bne``, ``blt``, ``bge``, ``bltu``, ``bgeu``, ``c.beqz``, ``c.bnez``
     - ``B``
     - The outcome is recomputed from the source registers and must agree with the next PC.
   * - ``jal`` with ``rd`` = ``ra`` or ``t0``
     - ``C``
     -
   * - ``jal`` with any other ``rd``, ``c.j``
     - ``J``
     - A ``jal`` that links to a register other than ``ra`` or ``t0`` does not push the return stack.
   * - ``jalr`` with ``rd`` = ``x0`` and ``rs1`` = ``ra`` or ``t0``, ``c.jr ra``, ``c.jr t0``
     - ``R``
     -
   * - Any other ``jalr`` with ``rd`` = ``x0``, any other ``c.jr``
     - ``I``
     -
   * - ``jalr`` with ``rd`` other than ``x0``, ``c.jalr``
     - ``K``
     - A ``jalr`` that both links and reads a link register is still a call, with no pop.
   * - ``lb``, ``lh``, ``lw``, ``ld``, ``lbu``, ``lhu``, ``lwu``, ``c.lw``, ``c.ld``, ``c.lwsp``, ``c.ldsp``
     - ``N``
     - ``is_load`` is ``1`` unless ``rd`` is ``x0``.

Floating-point loads and atomic instructions are refused by the converter with an error, because QEMU's log does not include the registers they write. None of the programs uses them.

A value is narrow when it sign-extends from 16 bits, that is, when it lies between -32768 and 32767 as a signed 64-bit number. Every other value is wide.

Programs
--------

The sources are in ``dv/tests/cases/workloads/``. Programs written in C are built with ``-march=rv64gc -mabi=lp64d -O2``, or ``-Os`` where the table says so. The assembly programs place their loops and branches by hand. Every program checks its own result and exits with status 0 only when the result is right, and the converter fails on any other status.

.. list-table::
   :header-rows: 1
   :widths: 18 10 52 20

   * - Program
     - Build
     - What it exercises
     - Instructions
   * - ``pointer_chase``
     - C, ``-O2``
     - A 512-node linked list in shuffled order, walked 41 times. Each node yields a wide pointer load and a value load, and a data-dependent branch.
     - 136,454
   * - ``jump_table``
     - C, ``-O2``
     - A stack-machine interpreter that dispatches 13 opcodes through a ``switch`` compiled to a jump table. It gives indirect jumps with many targets from one PC.
     - 197,159
   * - ``recursion``
     - assembly
     - Recursion 32 and 40 levels deep, one caller that calls a leaf 40 times, and a helper called with ``jal t0`` that returns with ``jr t0``. It is repeated 60 times.
     - 105,715
   * - ``strided_sum``
     - C, ``-O2``
     - Sums of ``int16_t`` and ``int64_t`` arrays at unit and larger strides, so loads repeat with a steady stride.
     - 113,134
   * - ``hash_probe``
     - C, ``-Os``
     - Inserts and lookups in a 1,024-slot open-addressing hash table with linear probing, hitting and missing.
     - 183,795
   * - ``counter_loop``
     - assembly
     - Three loops that each fit in one fetch block: an array sum, a counter kept in memory (load values 0 to 2047), and a reload of the constant -77.
     - 125,078
   * - ``narrow_wide``
     - C, ``-O2``
     - Loads whose values cross between narrow and wide in both directions, around +32767 and around -32768, both from an array and from a counter in memory.
     - 128,846
   * - ``window_straddle``
     - assembly
     - A 4-byte conditional branch (taken and not taken), jump, call, return and load, each at offset 30 of a 32-byte window, so it straddles into the next window. A compressed branch sits in the last halfword of a window as well.
     - 142,143
   * - ``ubtb_loop``
     - assembly
     - A 1,000-iteration loop of two fetch blocks (a load, a sign branch that is never taken and a jump, then the loop branch), run 8 times with a leaf call between runs. The whole run uses 10 distinct fetch blocks, which fits the 64-entry micro-BTB, and almost every branch repeats its last outcome. It is the trace for the blocks-per-cycle measurement.
     - 72,122
   * - ``many_functions``
     - C, ``-Os``
     - 256 small functions, each called directly and through a table of function pointers, which spreads the run over 744 distinct fetch blocks. It is the trace for the gating measurement on code that does not fit the micro-BTB.
     - 62,867

The instruction counts and block counts were measured by ``make traces`` and ``trace_stats.py``. A fetch block here follows the architecture's rule on the committed path: it starts at a PC and ends after a taken CFI or at the end of its 32-byte window, and a 4-byte instruction at offset 30 belongs to the block in which it starts.

Self-check
----------

The test ``traces_selfcheck`` (``make test-traces_selfcheck``) reads every trace back and checks it against its program. The disassembly used for comparison comes from ``riscv64-unknown-elf-objdump -M no-aliases``, which decodes the instructions independently of the converter.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - Rule
   * - Format
     - Every line has the seven fields in the form given above, and the field rules for ``taken``, ``target`` and ``value`` hold.
   * - Flow
     - Each line starts where the previous one went.
   * - Decode
     - Size, kind and ``is_load`` of every line agree with the disassembly at that PC under the kind rules.
   * - Load extension
     - A byte, halfword or word load value is exactly the sign or zero extension that its mnemonic produces.
   * - Direct targets
     - A direct jump, call or taken branch always goes to the same target.
   * - Calls and returns
     - A software return stack is pushed by every ``C`` and ``K`` and popped by every ``R``. Each return must go to the address its call pushed, and no return may find the stack empty.
   * - End
     - The last line is the exit ``ecall``.
   * - Length
     - Every program runs between 20,000 and 300,000 instructions.
   * - Purpose
     - Each program must show what it was written for (for example a call stack 42 deep in ``recursion``, all four crossings in ``narrow_wide``, every listed CFI at offset 30 in ``window_straddle``, at most 64 distinct blocks in ``ubtb_loop`` and more than 256 in ``many_functions``). A program without a purpose check fails.
   * - Known values
     - Loads whose values the source fixes must show them: the counter run 0 to 2047 and the constant -77 in ``counter_loop``, and 9 for the load at offset 30 in ``window_straddle``.
   * - Repeatability
     - ``ubtb_loop`` is converted a second time and must give the same bytes.

Limitations
-----------

The value of a full 64-bit load is checked against an expected value only for the loads listed under known values. Every other 64-bit load value is taken from QEMU's register dump as it stands, and the self-check confirms only its width rule.

The kind rules are applied by both the converter and the self-check, so a rule that is wrong in the same way in both would not be found. No program uses a ``jal`` that links to a register other than ``ra`` or ``t0``, or a ``jalr`` that links and also reads a link register, so those two rules are not exercised.

QEMU runs each instruction as its own translation block with logging on, which costs about 40 µs per instruction. ``make traces`` converts three programs at a time (set ``WORKLOAD_JOBS`` to change it), and the whole set took under a minute.
