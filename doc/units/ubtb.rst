Micro-BTB
=========

``sbp_ubtb`` gives the first prediction of a fetch block in S1, in the same cycle as the PC is presented, so that a taken branch costs no bubble. It holds 64 fully associative entries in flops, each describing one fetch block by its start PC. On a miss it answers the next window, not taken. The entries are written from S3 with the main prediction, and the update engine sets bits of their tagged-table masks.

Entry
-----

An entry is 64 bits including its valid bit. The valid bits and the replacement state are reset, and the other fields are written before they are read.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Content
   * - ``valid``
     - 1
     - Entry holds a block.
   * - ``tag``
     - 12
     - Partial tag of the start PC (see `Tag`_).
   * - ``end_off``
     - 4
     - Offset of the last halfword of the block.
   * - ``straddle``
     - 1
     - The block takes the first halfword of the next window.
   * - ``taken``
     - 1
     - The block ends with a taken CFI.
   * - ``cfi_off``, ``cfi_kind``, ``cfi_rvc``
     - 4, 3, 1
     - The CFI that ends the block.
   * - ``target_low``
     - 21
     - Target bits ``[21:1]`` of a taken block.
   * - ``push``
     - 4
     - Global history push of the block.
   * - ``hints``
     - 4
     - BTB hints (has-conditional, has-indirect, has-far-target, has-load).
   * - ``tage_mask``
     - 8
     - Tagged tables to read for the block.

Tag
~~~

The 12-bit tag is an XOR of the start PC in 12-bit chunks:

.. code-block:: text

   tag = pc[12:1] ^ pc[24:13] ^ pc[36:25] ^ {1'b0, pc[47:37]}

Two blocks with the same tag share an entry. The BTB check in S3 corrects the prediction when that happens.

Lookup
------

In every cycle the unit compares the tag of ``lookup_i.pc`` with every valid entry. ``rsp_o`` is combinational from the PC and the entry flops.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Field
     - Hit
     - Miss
   * - ``hit``, ``entry``
     - 1, matching entry
     - 0, 0
   * - ``pred.end_off``, ``pred.straddle``
     - From the entry
     - 15, 0
   * - ``pred.taken``, ``pred.cfi_*``
     - From the entry
     - 0, offset 0, ``CFI_NONE``, 0
   * - ``pred.target``
     - Taken: ``{pc[47:22], target_low, 1'b0}``. Not taken: next window, plus 2 when ``straddle`` is set.
     - Next window (``{pc[47:5] + 1, 5'b0}``)
   * - ``pred.push``
     - From the entry
     - Count 0
   * - ``hints``, ``tage_mask``
     - From the entry
     - 0

When ``cfg_i.en_ubtb`` is clear the unit never hits and answers the miss column. Training continues, so the entries are current when the enable is set again.

Training
--------

The pipeline trains the unit from S3 (``train_i``) when the block is not squashed and the BTB hit for it or the micro-BTB hit for it in S1. The unit matches ``train_i.start_pc`` against its entries again, because the entry that answered in S1 may have been replaced in the meantime. ``train_i.hit`` and ``train_i.entry`` are not used.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - A valid entry has the tag
     - That entry is rewritten with the new prediction, hints and mask.
   * - No entry has the tag
     - An entry is allocated: the lowest-numbered invalid entry, or else the pseudo-LRU victim.
   * - The block is taken and ``target[47:22]`` differs from ``start_pc[47:22]``
     - Nothing is allocated, and an entry with the tag is invalidated, because the target cannot be stored.

The written prediction is the S3 final prediction, so a block whose BTB entry was lost is written with the next-window answer and stops causing overrides.

Replacement
~~~~~~~~~~~

Replacement is a binary tree pseudo-LRU of 63 bits. Node 0 is the root, and node *n* has children 2\ *n* + 1 (left, lower entries) and 2\ *n* + 2 (right). A node bit of 1 points right. The victim is found by following the bits from the root. Touching entry *e* sets every node on its path to point away from it, taking the entry index from its most significant bit at the root.

An entry is touched when it hits for a lookup that fires (``lookup_i.valid``) and when a training writes it. Both touches in one cycle are applied, the lookup first. All tree bits are 0 after reset.

Tagged-table mask
~~~~~~~~~~~~~~~~~

The mask records which tagged TAGE tables hold an entry for the block, so that only those tables are read when read gating is on. The pipeline computes the mask it trains with from what the block read in S1. For each table that was read, the bit is the table's hit (``tage_meta.hit``). For a table that was not read, the bit keeps the value from the S1 answer (0 on an S1 miss).

The update engine sets bits with ``mask_set_i`` when it allocates in a tagged table for a block. The start PC is matched by tag, and the bits are ORed into a valid matching entry. When a training writes the same entry in the same cycle, the set bits are ORed into the trained mask. When the training allocates a different entry, a mask set that matched the old contents is dropped.

Note that a mask bit set while the same block is between S1 and S3 is overwritten by that block's training, which carries the mask of its S1 answer. The next allocation by the update engine sets it again.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 8 20 52

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg_i``
     - in
     - ``cfg_t``
     - ``en_ubtb`` enables hits.
   * - ``lookup_i``
     - in
     - ``lookup_req_t``
     - S1 PC. ``valid`` marks a lookup that fires, for replacement.
   * - ``rsp_o``
     - out
     - ``ubtb_rsp_t``
     - S1 answer.
   * - ``train_i``
     - in
     - ``ubtb_train_t``
     - Training from S3.
   * - ``mask_set_i``
     - in
     - ``ubtb_mask_set_t``
     - Tagged-table mask bits from the update engine.

The unit asserts that at most one entry matches a lookup and a training, that it never hits while disabled, and that its answer is known whenever a lookup fires.
