History
=======

``sbp_hist`` keeps the speculative global history, the path history and the sixteen folded registers that the tagged TAGE tables hash with the PC. Both histories are circular buffers in flops with a write position. Each FTQ entry checkpoints only the two positions, so a redirect restores a position and recomputes the folds from the buffer, while the bits older than the checkpoint stay where they are.

Global history
--------------

The global buffer holds 1,024 bits (``GhistBits``) and its write position ``ghist_ptr`` is 10 bits. The position names the next bit to be written, so the newest bit is at ``ghist_ptr - 1`` and history bit *h*\ :sub:`i` (with *h*\ :sub:`0` the newest) is at ``ghist_ptr - 1 - i`` modulo 1,024.

A block pushes the ``hist_push_t`` of its prediction. ``count`` is 0, 1 or 2, and ``bits[0]`` is written before ``bits[1]``, so with a count of 2 ``bits[1]`` becomes *h*\ :sub:`0`. The bits are the conditional branches of the block in slot order, up to and including the CFI that ends the block (0 for not taken, 1 for taken). After the push, ``ghist_ptr`` has advanced by ``count``.

The longest history is 640 bits. At most 48 blocks of 2 bits are in flight between the oldest checkpoint and the write position, so the 640 bits behind any live checkpoint are never overwritten.

Path history
------------

The path buffer holds 256 bits (``PhistBits``) with an 8-bit write position ``phist_ptr``. A block that ends in a taken CFI writes two bits formed from its target address *t*:

.. code-block:: text

   p[1:0] = t[2:1] ^ t[4:3] ^ t[6:5] ^ t[8:7]

``p[0]`` is written first and ``p[1]`` second, and ``phist_ptr`` advances by 2 (``PhistPerCfi``). A block that is not taken leaves the path history unchanged.

``path_hist_o`` carries the newest 64 path bits, newest first: bit *i* is the buffer bit at ``phist_ptr - 1 - i`` modulo 256. It is a function of the registers, so in S1 it is the path history that the S1 block saw before its own push.

Folded registers
----------------

Each tagged table *t* has an index fold of 9 bits (``TageIdxWidth``) and a tag fold of 12 bits (``TageTagWidth``) over its history length *L* (``TageHistLen``: 5, 10, 20, 40, 80, 160, 320, 640). The fold is a repeated XOR. The newest *L* bits are cut into chunks of the fold width *W*, starting at *h*\ :sub:`0`, and the chunks are XORed together, with the last chunk padded with zeros.

.. code-block:: text

   fold[j] = XOR of h[i] for every i < L with i mod W = j

``folds_o`` is the register value, which is the fold of the history before the S1 block's push. After reset every buffer bit and every fold is 0.

A push of one bit *b* updates a fold without reading the whole window. The register is rotated left by one inside its width, *b* is XORed into bit 0, and the bit that leaves the length (the old *h*\ :sub:`L-1`) is XORed into bit *L* mod *W*. A push of two bits repeats the step, so the second step cancels the old *h*\ :sub:`L-2`. The leaving bits are read from the buffer at ``ghist_ptr - L`` and ``ghist_ptr - L + 1`` from the position register at the start of the cycle, before the S1 answer is known, which keeps the S1 loop to the rotate and two XORs.

Checkpoints
-----------

``ckpt_o`` is ``{ghist_ptr, phist_ptr}`` before the S1 block's push. The pipeline hands it to the FTQ with the S1 allocation, and the FTQ returns it in ``redirect_i.hist``.

Changes in a cycle
------------------

At most one source changes the history in a cycle. A redirect comes first, then an S3 override, then the S1 push.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Source
     - Change
   * - Redirect (``redirect_valid_i``)
     - Both positions are set to ``redirect_i.hist``. ``redirect_i.push`` is written there, and two path bits from ``redirect_i.target`` are written when ``redirect_i.taken`` is set and ``redirect_i.replay`` is clear. All sixteen folds are recomputed from the buffer at the restored position (a rotate of the 1,024 bits and a fixed XOR network) and then advanced by the push, in the same cycle.
   * - Override (``override_i``)
     - The positions and folds return to the values that the block in S3 saw in S1, and the block's final push (``override_push_i``) and path bits (``override_target_i``, when taken) are applied to them. The unit keeps a copy of the S1 folds, positions and leaving bits for the blocks in S2 and S3 for this purpose.
   * - S1 push (``s1_push_valid_i``)
     - The S1 block's push and, when it is taken, its path bits are applied at the current positions.

After a redirect the folds, the global and path history and the positions equal the entry's checkpoint plus the corrected outcome. Bits written beyond the write position by squashed blocks are left in the buffer and are overwritten before they are ever read.

Parameters
----------

The defaults give the unit that this chapter describes. Smaller values are used only to lay the unit out on its own (see the section on units at reduced size in the Synthesis and layout chapter).

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Parameter
     - Default
     - Meaning
   * - ``Tables``
     - ``TageTables`` (8)
     - Tables with folds, from the shortest history. The folds of the other tables in ``folds_o`` are 0.
   * - ``GlobalBits``
     - ``GhistBits`` (1,024)
     - Bits of the global buffer, a power of two. The write position has log2(``GlobalBits``) bits, so the unit takes the low bits of ``redirect_i.hist.ghist_ptr`` and extends ``ckpt_o.ghist_ptr`` with zeros.

Elaboration fails unless ``GlobalBits`` is at most ``GhistBits`` and holds the longest kept history plus two bits for each FTQ entry (``TageHistLen[Tables-1] + 2 * FtqDepth``).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 16 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - ``logic``
     - Clock and active-low asynchronous reset.
   * - ``ctrl_i``
     - in
     - ``pipe_ctrl_t``
     - Stage control. ``s2_valid`` moves the S2 copy to S3.
   * - ``s1_push_valid_i``
     - in
     - ``logic``
     - The S1 block fires. Must equal ``ctrl_i.s1_fire``.
   * - ``s1_push_i``
     - in
     - ``hist_push_t``
     - Global push of the S1 prediction.
   * - ``s1_target_i``
     - in
     - ``path_push_t``
     - Taken flag and next PC of the S1 prediction.
   * - ``override_i``
     - in
     - ``logic``
     - The S3 block overrides its S1 prediction.
   * - ``override_push_i``, ``override_target_i``
     - in
     - ``hist_push_t``, ``path_push_t``
     - Final push, taken flag and next PC of the S3 block.
   * - ``redirect_valid_i``, ``redirect_i``
     - in
     - ``logic``, ``redirect_t``
     - Redirect from the FTQ with checkpoint, corrected push, taken, replay and target.
   * - ``ckpt_o``
     - out
     - ``hist_ckpt_t``
     - Positions before the S1 block's push.
   * - ``folds_o``
     - out
     - ``tage_folds_t``
     - Index and tag folds of every tagged table.
   * - ``path_hist_o``
     - out
     - ``path_hist_t``
     - Newest 64 path-history bits, newest at bit 0.

Assertions
----------

With ``SBP_ASSERT_ON`` defined, ``FoldsMatchRecompute_A`` compares the sixteen folded registers with a full recompute from the buffer at the write position in every cycle. Further assertions check that the S1 push matches ``ctrl_i.s1_fire``, that an override never meets an S1 push, that an override has a block in S3 and that no push count is 3.

Testbench
---------

``make test-unit_hist`` builds the unit with its testbench in ``build/hist/unit_hist`` and runs it with seeds 1, 2 and 3 for 20,000 cycles each, starting from random flop contents. The testbench drives random S1 pushes, overrides of the block in S3 and redirects to random in-flight blocks with random corrected pushes, taken flags and replay flags. It holds up to 47 blocks in flight and retires slowly in alternate phases of 1,000 cycles, so the queue fills. A reset is applied in mid-traffic at cycle 10,000.

The model in the testbench keeps each history as a shift register, newest bit first, and a copy of both per in-flight block. Every cycle it compares ``folds_o`` with the folds computed from the definition above and ``path_hist_o`` with its newest 64 path bits. After each redirect it also checks that the positions equal the checkpoint plus the push count and the path advance. The run fails if any check fails, if an assertion fires, or if it saw no override, redirect, taken block, two-bit push or full queue.
