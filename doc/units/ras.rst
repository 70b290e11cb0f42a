Return stack
============

``sbp_ras`` predicts return targets. It has two parts, both in flops:

* a *committed stack* of 32 return addresses, pushed and popped when blocks retire;
* a *speculative queue* of 48 entries, written by calls at S3. An entry holds a return address and a link to the top it was pushed over, which is either another queue entry or the committed stack.

A queue entry stays allocated until the block that pushed it retires or is squashed, so no later push can overwrite an entry that a live checkpoint can still reach. Because every in-flight block pushes at most once and the FTQ holds 48 blocks, the queue never overflows.

Behaviour
---------

Seen from its ports, the unit behaves exactly like this stack, which is what a reference model should implement:

* The stack has 32 levels, a pointer *p* (0 to 31) and a depth *d* (0 to 32). After reset *p* = 0 and *d* = 0.
* A push of address *a* sets *p* to (*p* + 1) mod 32, writes *a* at level *p* and sets *d* to min(*d* + 1, 32). Deeper recursion therefore loses its oldest addresses.
* A pop with *d* > 0 sets *p* to (*p* − 1) mod 32 and decrements *d*. A pop with *d* = 0 changes nothing.
* The top is level *p*. It is valid when *d* > 0.
* Every block's checkpoint is the whole stack as S3 saw it, before the block's own push or pop. A redirect restores the checkpoint of the redirected block, then applies that block's corrected call or return.

A level overwritten by a push 32 levels deeper can never be read again, because the depth reaches 0 first. The queue and the committed stack together reproduce these contents without copying the stack into each checkpoint.

Operations
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Event
     - Effect
   * - S3 push
     - ``s3_push_i`` with ``ctrl_i.s3_fire``. The address ``s3_push_addr_i`` is written into the queue at TOSW, linked to the current top. TOSR moves to that entry and TOSW advances.
   * - S3 pop
     - ``s3_pop_i`` with ``ctrl_i.s3_fire``. When the top is a queue entry, TOSR follows its link. Otherwise the top is read from the committed stack.
   * - Redirect
     - ``redirect_valid_i``. The pointers are loaded from ``redirect_i.ras``. Then a taken ``CFI_CALL`` or ``CFI_ICALL`` pushes its return address (``start_pc`` window, ``offset``, plus 2 or 4 by ``rvc``), and a taken ``CFI_RET`` pops. Every other kind leaves the restored pointers. S3 operations in the same cycle are ignored, because the pipeline kills S3 with every redirect. Queue entries written after the checkpoint are freed.
   * - Retire
     - ``retire_valid_i``. A push writes ``retire_i.addr`` into the committed stack and frees the oldest queue entry. A pop moves the committed pointer down unless the committed depth is 0.

Every predecode or backend redirect kind follows the same rule. For example, a backend redirect of a conditional branch restores the checkpoint and applies nothing, a backend return restores it and pops, and a value replay restores it and applies nothing.

The speculative pointers are checkpointed per FTQ entry as ``ras_ckpt_t``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - ``tosr``, ``tosr_spec``
     - Queue entry at the top, valid when ``tosr_spec`` is set.
   * - ``tosw``
     - Next queue entry to write.
   * - ``commit_ptr``
     - The stack pointer *p*, which also indexes the committed stack.
   * - ``commit_depth``
     - The depth *d*.

The top is read from the queue when ``tosr_spec`` is set and the entry is still allocated, and from the committed stack at ``commit_ptr`` otherwise. A retired push has written its address at that level of the committed stack, so both places hold the same address.

Outputs
-------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Output
     - Value
   * - ``top_valid_o``, ``top_o``
     - Current top for a return at S3. Valid when *d* > 0 and ``cfg_i.en_ras`` is set.
   * - ``ckpt_o``
     - Current pointers. The pipeline writes them to the FTQ with the S3 block.
   * - ``redirect_top_valid_o``, ``redirect_top_o``
     - Top of the checkpoint on ``redirect_i.ras``, before the corrected operation. This is the target of a predecode return correction. It is valid when the checkpoint's depth is not 0 and ``cfg_i.en_ras`` is set.

When ``cfg_i.en_ras`` is clear the unit gives no prediction but keeps tracking pushes, pops, redirects and retires, so setting it again resumes with a correct stack.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - ``logic``
     - Clock and asynchronous active-low reset.
   * - ``cfg_i``
     - in
     - ``cfg_t``
     - Only ``en_ras`` is used.
   * - ``ctrl_i``
     - in
     - ``pipe_ctrl_t``
     - Only ``s3_fire`` is used.
   * - ``s3_push_i``, ``s3_pop_i``, ``s3_push_addr_i``
     - in
     - ``logic``, ``logic``, ``va_t``
     - Speculative call or return of the S3 block.
   * - ``top_valid_o``, ``top_o``
     - out
     - ``logic``, ``va_t``
     - Current top.
   * - ``ckpt_o``
     - out
     - ``ras_ckpt_t``
     - Current pointers.
   * - ``redirect_valid_i``, ``redirect_i``
     - in
     - ``logic``, ``redirect_t``
     - Redirect from the FTQ.
   * - ``redirect_top_valid_o``, ``redirect_top_o``
     - out
     - ``logic``, ``va_t``
     - Top of the restored checkpoint.
   * - ``retire_valid_i``, ``retire_i``
     - in
     - ``logic``, ``ras_retire_t``
     - Committed call or return.

Reset
-----

The pointers, the queue occupancy and the committed stack pointers are reset. The address arrays are not, because no address is read while the depth is 0.

Assertions
----------

With ``SBP_ASSERT_ON`` the unit checks that after every redirect the pointers equal the checkpoint plus the corrected call or return, that a followed link always names an older entry, that the queue never overflows, that a retire push always has an allocated queue entry, and that no event pushes and pops at once.

Synthesis
---------

``make synth-ras`` synthesizes the unit alone on ASAP7. A run before commit ``0537536``, made with the speed script and without the floorplan step (see the Synthesis and layout chapter), reported 4,144 registers, a largest flop array of 2,592 bits (the speculative queue), a worst setup slack of 1,246.6 ps at the slow corner and a worst hold slack of 50.9 ps at the fast corner with ideal clocks.

Verification
------------

``make test-unit_ras`` builds ``dv/unit/ras`` in ``build/ras/unit_ras`` and runs four seeds, with assertions on. The testbench keeps the 32-level stack above, stores a copy of it with each in-flight block (at most 47), and compares ``top_o`` in every cycle and ``redirect_top_o`` on every redirect. Wrong-path blocks are never retired, as in the core.

The random part runs 60,000 cycles in phases: balanced calls and returns, recursion deeper than 32 levels, unwinding below the bottom of the stack, many redirects with a full queue, a reset in mid-traffic and a phase with the stack disabled. It fails when it reaches no underflow, no push past 32 levels, no redirect or no retire.

The program part replays three call sequences and checks each real return against the program's own stack. After each real block a wrong path of one to eight random calls and returns follows with a probability of 30%, and a redirect to its first block brings back the next real block.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Sequence
     - Returns predicted
     - Without prediction
     - Wrong
   * - A caller that calls a leaf 40 times, then returns
     - 41
     - 0
     - 0
   * - Recursion 32 deep
     - 32
     - 0
     - 0
   * - Recursion 40 deep
     - 32
     - 8
     - 0

These are the required figures, and every seed of ``make test-unit_ras`` meets them. The test also fails when its wrong paths never push past 32 levels or never pop below the bottom.
