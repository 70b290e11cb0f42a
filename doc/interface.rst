Interface
=========

Starboard-BPU has one clock, ``clk_i``, and one active-low reset, ``rst_ni``. The reset is asserted asynchronously and released through a two-stage synchronizer, so the block leaves reset on the second rising edge after ``rst_ni`` rises. All types below are from ``sbp_pkg``. Addresses are 48-bit virtual addresses and bit 0 of a PC is never used.

A *window* is a 32-byte aligned region of code. An *offset* is the halfword position (0 to 15) of an instruction inside its window. A *fetch block* starts at any halfword of a window and ends at the window's end or just after the first CFI predicted taken. A 4-byte CFI that starts at offset 15 belongs to the block in which it starts, and the block then *straddles* into the next window by 2 bytes.

Every block is named by its FTQ index (0 to 47). An index is *in flight* from the cycle after its block first appears on the fetch port until the block retires or is squashed. Indexes are handed out in increasing order modulo 48. Age comparisons between indexes are made relative to the oldest in-flight index.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 8 67

   * - Port
     - Dir
     - Meaning
   * - ``clk_i``
     - in
     - Clock, 333 MHz.
   * - ``rst_ni``
     - in
     - Asynchronous active-low reset.
   * - ``boot_addr_i``
     - in
     - First fetch PC after reset. Sampled in the first cycle after reset. Must be stable while ``rst_ni`` is low and for two cycles after it rises.
   * - ``fetch_valid_o``, ``fetch_ready_i``, ``fetch_block_o``
     - out
     - One fetch block per transfer, in FTQ order (valid/ready).
   * - ``fetch_flush_valid_o``, ``fetch_flush_idx_o``
     - out
     - Blocks from this FTQ index onward that were already transferred are void.
   * - ``pd_valid_i``, ``pd_redirect_i``
     - in
     - Predecode correction of one fetched block.
   * - ``rename_req_i[1:0]``, ``rename_rsp_o[1:0]``
     - in/out
     - Value prediction hand-out, answered in the next cycle.
   * - ``load_wb_i[2:0]``
     - in
     - Load writeback validation of handed-out predictions.
   * - ``vflush_valid_o``, ``vflush_o``
     - out
     - Request to flush after a load whose prediction was wrong.
   * - ``commit_i[3:0]``, ``commit_count_i``
     - in
     - Committed instructions in program order, and how many instructions committed this cycle.
   * - ``be_valid_i``, ``be_redirect_i``
     - in
     - Backend redirect.
   * - ``apb_req_i``, ``apb_rsp_o``
     - in/out
     - APB4 slave for configuration, status and counters.

Fetch port
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``ftq_idx``
     - Index of the block.
   * - ``start_pc``
     - Address of the first instruction of the block.
   * - ``end_off``
     - Offset of the last halfword of the block inside the start window.
   * - ``straddle``
     - The block also takes the first halfword of the next window (a 4-byte CFI at offset 15).
   * - ``taken``
     - The block ends with a CFI predicted taken.
   * - ``cfi_off``, ``cfi_kind``
     - Offset and kind of that CFI, valid when ``taken`` is set.

The fields of ``fetch_block_o`` are defined only while ``fetch_valid_o`` is set. Blocks are transferred in FTQ order. When the prediction of a block already transferred changes inside the block (the S3 override), ``fetch_flush_valid_o`` names that block's index and the block is transferred again with its new range. Every redirect also raises the flush with the index of the block after the redirected one. The fetch unit must drop every transferred block at or after the flush index in FTQ order, including a transfer that completes in the same cycle as the flush. A block that is not predicted taken falls through to the next window (``start_pc`` of the next block is the window end, or the window end plus 2 when it straddles). A 4-byte instruction at offset 15 that is not a CFI belongs to the block in which it starts, and the block is not marked as straddling. The next block then starts at the window end, inside that instruction, and the fetch unit takes the instruction's second half from there.

After a backend redirect presented in cycle *t*, the first block of the corrected path is on the fetch port no later than cycle *t+2*. This also holds for a redirect to the youngest entry of a full FTQ. A second redirect to the youngest entry before any block retires waits for a retire: its corrected block is then on the fetch port no later than two cycles after the cycle in which the last instruction of the oldest block commits (retire in the next cycle, allocation and transfer in the cycle after), or two cycles after the redirect if that is later, unless a value flush request holds the oldest block.

Predecode correction
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``ftq_idx``
     - Block being corrected.
   * - ``cfi_valid``
     - A direct jump, call or return at ``offset`` ends the block. When clear, the predicted CFI does not exist and no unconditional CFI lies in the block, so the block runs to the window end.
   * - ``offset``, ``kind``, ``rvc``
     - Position, kind and size (``rvc`` set for 2 bytes) of that CFI.
   * - ``target``
     - Target of a direct jump or call. For a return the target comes from the return stack restored to the block's checkpoint.

Predecode never changes a conditional branch's direction. A correction for an index that is not in flight is ignored and counted.

Backend redirect
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``ftq_idx``, ``offset``
     - Instruction that redirects. Every younger instruction is squashed.
   * - ``kind``, ``rvc``
     - Kind and size of the instruction when it is a CFI (``CFI_NONE`` otherwise).
   * - ``taken``, ``target``
     - Resolved direction and the next PC after the instruction.
   * - ``replay``
     - A value replay: the instruction at ``offset`` is the load that had a wrong value and ``target`` is the address after it.

A backend redirect for an index that is not in flight is ignored and counted. The FTQ applies a backend redirect one cycle after it is presented, and the index must still be in flight in that cycle: a redirect whose block retires or is squashed in the cycle it is presented or in the next cycle is ignored too. An ignored redirect changes nothing at the ports except ``REDIRECT_IGNORED``, which counts it one cycle after it was presented. No fetch flush is raised for it, fetch goes on with the blocks it would have squashed, and the first block of its corrected path never comes. When a backend redirect and a predecode correction are valid in one cycle, the backend redirect wins and the correction is dropped. A redirect at or below the highest committed offset of its block retires the block at once, because the block's remaining instructions were squashed. A redirect never names an instruction older than one that had already committed before the redirect's cycle, because committed instructions cannot be squashed. An assertion in the FTQ flags a violation.

Commit port
~~~~~~~~~~~

Each lane carries one committed instruction of interest, in program order across lanes and cycles: every CFI (taken or not), every load, and the last instruction of every block. Other instructions are only counted in ``commit_count_i`` (0 to 8, counting every committed instruction, including those in lanes).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``valid``
     - Lane carries an instruction. Valid lanes are packed from lane 0.
   * - ``ftq_idx``, ``offset``
     - Position of the instruction.
   * - ``kind``, ``rvc``, ``taken``, ``target``
     - CFI kind, size, outcome and the next PC when taken.
   * - ``is_load``, ``value``
     - Load and its architectural value (64 bits, sign-extended for narrow loads as the core writes the register).
   * - ``last``
     - Last instruction of the block. The block retires after its last instruction commits.

The commit port has no ready. It accepts every lane in every cycle out of reset. A commit for an index that is not in flight is a protocol error and is flagged by an assertion.

Rename port
~~~~~~~~~~~

A lane presents the FTQ index and offset of a load. In the next cycle the lane answers ``hit`` with the predicted ``value`` and a tracker ``tag`` when a prediction for exactly that load was released and is still held. The core may use a value only when ``hit`` is set, and must then validate it on a writeback port with that tag. Asking twice for the same load returns the same answer.

Load writeback and value flush
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A writeback carries a tracker tag and the loaded value. A matching value completes the tracker entry. A mismatch raises ``vflush_valid_o`` exactly one cycle after the writeback, naming the load's FTQ index and offset and carrying the correct value. When several writebacks of one cycle mismatch, the request names the oldest, and the others wait for the resulting redirect, which squashes them. The core answers every request with a backend redirect with ``replay`` set at that load. The core must not commit any instruction younger than a load whose predicted value it used until the cycle after the flush request window of the load's writeback has passed, or until the replay arrives. The core never sends a writeback for a load after the redirect that squashes it. A writeback in the same cycle as a redirect that squashes its load raises no request.

Collisions on one entry
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in one cycle
     - Outcome
   * - Backend redirect and predecode correction
     - Backend wins, the correction is dropped.
   * - Redirect and commit of the same entry
     - Commit lanes are applied first, then the redirect.
   * - Redirect and retire of the same entry
     - The retire happens, and the redirect is then not in flight and is ignored and counted.
   * - Backend redirect in cycle *t* whose entry retires in *t* + 1
     - The redirect is applied in *t* + 1 only, so the retire wins as in the row above.
   * - Backend redirect in cycle *t* whose entry is squashed in *t* by a redirect or an override of an older entry
     - The squash proceeds. The backend redirect is no longer in flight and is ignored and counted.
   * - Redirect and S3 override
     - The redirect wins and every block in S1 to S3 is squashed.
   * - Predecode correction of an entry still in S3
     - The correction is applied. The S3 prediction of that entry is dropped and the entry keeps no predictor metadata, so its retire updates no tagged state.
   * - Predecode correction on the port in the cycle in which S3 overrides the same block
     - The override is applied first and the block is transferred again. The correction follows, and the first block of the corrected path may come one cycle later than the two-cycle bound (cycle *t+3*). Each cycle in which the block sent again waits on a stalled fetch port moves that bound by one cycle. The bound of a backend redirect is unaffected.
   * - Redirect at a load's own offset in the cycle of that load's mismatching writeback
     - The load is not squashed, so the flush request is raised. The retire hold of the request ends only with a redirect received after the request that is at or older than the load.
   * - Writeback whose tag no tracker entry holds
     - Ignored. No request and no training.
   * - Writeback and squash of the same load
     - The squash wins, no request is raised.
   * - APB write to an enable while blocks are in flight
     - The new enables apply to lookups in S1 from the next cycle. Blocks already past S1 keep what they read. Disabling a component also discards its updates from the next cycle.

Reset
-----

While the block is in reset, ``fetch_valid_o``, ``vflush_valid_o``, ``fetch_flush_valid_o`` and ``pd``/``be``/``commit``/``load_wb``/``rename`` inputs are ignored or low, and ``pready`` is low. The first block after reset starts at ``boot_addr_i`` and is on the fetch port in the first cycle after the internal reset is released. The tables are then cleared by a sweep of one row per bank per cycle. Until a table's sweep ends, its lookups miss and its updates are discarded and counted.

Registers
---------

The register map is given in :doc:`registers`.
