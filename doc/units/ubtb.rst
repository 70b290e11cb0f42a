Micro-BTB
=========

``sbp_ubtb`` gives the first prediction of a fetch block in S1, in the same cycle as the PC is presented, so that a taken branch costs no bubble. It holds 64 fully associative entries in flops, each describing one fetch block by its start PC, and a 1,024-entry array of window kind hints for blocks it does not hold. On a miss it answers the next window, not taken. The entries are written from S3 with the main prediction. The kind hints decide which table macros a lookup reads when read gating is on (see the power chapter).

Entry
-----

An entry is 48 bits including its valid bit. The valid bits and the replacement state are reset, and the other fields are written before they are read.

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
     - 19
     - Target bits ``[19:1]`` of a taken block.
   * - ``push_count``
     - 2
     - Number of global history bits the block pushes.
   * - ``hints``
     - 4
     - Kind hints (has-conditional, has-indirect, has-far-target, has-load), the OR of the BTB hints of every training since allocation.

The end offset and the push bits are not stored, because the S3 prediction fixes them from the other fields. ``end_off`` is ``cfi_off`` for a taken 2-byte CFI or a CFI at offset 15, ``cfi_off + 1`` for another taken CFI, and 15 for a block that is not taken. Of the pushed bits only the last can be 1, and it is 1 when the block ends with a taken conditional branch. Assertions check both on every training.

The target keeps 19 bits. A taken block can therefore be held only when its target lies in the same 1 MiB region as its start PC (``target[47:20]`` equal to ``start_pc[47:20]``). A block that jumps further is not held and costs an override (two bubbles) each time it is fetched.

Tag
~~~

The 12-bit tag holds the start offset exactly and an XOR of the window address in 8-bit chunks:

.. code-block:: text

   tag = {pc[12:5] ^ pc[20:13] ^ pc[28:21] ^ pc[36:29] ^ pc[44:37] ^ {5'b0, pc[47:45]}, pc[4:1]}

Two blocks with the same tag share an entry. They always start at the same offset, so a shared entry can give a wrong target or direction but never a CFI before the start of the block. Blocks within 8 KiB of each other never share a tag. An assertion checks that a taken hit never has ``cfi_off`` below the start offset.

Lookup
------

In every cycle the unit compares the tag of ``lookup_i.pc`` with every valid entry. ``rsp_o`` is combinational from the PC, the entry flops and the window hint array.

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
     - Rebuilt end offset, ``straddle``
     - 15, 0
   * - ``pred.taken``, ``pred.cfi_*``
     - From the entry
     - 0, offset 0, ``CFI_NONE``, 0
   * - ``pred.target``
     - Taken: ``{pc[47:20], target_low, 1'b0}``. Not taken: next window, plus 2 when ``straddle`` is set.
     - Next window (``{pc[47:5] + 1, 5'b0}``)
   * - ``pred.push``
     - ``push_count`` and the rebuilt bits
     - Count 0
   * - ``hints``
     - From the entry
     - From the window hint array

When ``cfg_i.en_ubtb`` is clear the unit never hits and answers the miss column, hints included. Training continues, so the entries are current when the enable is set again.

Window hints
------------

The window hint array holds the four kind hints of 1,024 windows in flops (4,096 bits), indexed by PC bits ``[14:5]``, so code within 32 KiB never shares an entry. A second array of 4,096 flops holds PC bits ``[18:15]`` of the window that wrote each entry. A lookup whose PC bits ``[18:15]`` differ from the stored ones gets all ones. Every hint entry is reset to all ones and every tag to 0, so a window that has not reached S3 since reset reads every table.

A block that goes from S3 and read the BTB (``train_i.hint_valid``) writes the entry of its window, hints and tag. The hints are the BTB hints on a BTB hit. On a BTB miss they are all ones when the block missed the micro-BTB in S1 and 0 when it hit, so ``train_i.hints`` is all ones only for a window write. All ones make the next micro-BTB miss of the window read every table until its BTB entry exists. The update engine allocates that entry for every retired block with a CFI or a load, and the next lookup of the window reads the BTB (it is never gated) and writes the real hints. A window that holds neither a CFI nor a load never gets a BTB entry, so its micro-BTB misses read every table. A window whose BTB was not read (``en_btb`` clear, or a BTB sweep running at any time from its S1 to its S3 cycle) writes nothing and keeps its hints.

Windows 32 KiB apart share an entry. When two such windows alternate, the one that did not write the entry reads every table, so it never reads with hints of the other window. Windows 512 KiB apart have the same tag and still share hints.

Training
--------

The pipeline trains the unit from S3 (``train_i.valid``) when the block is not squashed and the BTB hit for it or the micro-BTB hit for it in S1. The unit matches ``train_i.start_pc`` against its entries again, because the entry that answered in S1 may have been replaced in the meantime. ``train_i.hit`` and ``train_i.entry`` are not used.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - A valid entry has the tag
     - That entry is rewritten with the new prediction, and ``train_i.hints`` is ORed into its hints.
   * - No entry has the tag
     - An entry is allocated: the lowest-numbered invalid entry, or else the pseudo-LRU victim. Its hints are ``train_i.hints``.
   * - ``train_i.drop`` (redirect cycle only)
     - An entry with the tag of ``train_i.start_pc`` is invalidated.
   * - The block is taken and ``target[47:20]`` differs from ``start_pc[47:20]``
     - Nothing is allocated, and an entry with the tag is invalidated, because the target cannot be stored.

The written prediction is the S3 final prediction, so a block whose BTB entry was lost is written with the next-window answer and stops causing overrides.

Replacement
~~~~~~~~~~~

Replacement is a binary tree pseudo-LRU of 63 bits. Node 0 is the root, and node *n* has children 2\ *n* + 1 (left, lower entries) and 2\ *n* + 2 (right). A node bit of 1 points right. The victim is found by following the bits from the root. Touching entry *e* sets every node on its path to point away from it, taking the entry index from its most significant bit at the root.

An entry is touched when it hits for a lookup that fires (``lookup_i.valid``) and when a training writes it. Both touches in one cycle are applied, the lookup first. An allocation takes the victim that the tree names at the start of the cycle, before either touch. A lookup of a disabled unit touches nothing. All tree bits are 0 after reset.

Kept hints
~~~~~~~~~~

A rewrite never clears a hint bit of a live entry. A training whose BTB lookup missed, or whose BTB entry no longer holds the conditional slot, carries hints without ``has_cond``, and writing them would make the next lookups of the block skip both direction tables and predict its conditional not taken. Keeping the bits costs reads only for a block that really lost a kind. A bit is cleared when the entry is allocated to another block or invalidated.

Parameters
----------

The defaults give the unit that this chapter describes. Smaller values are used only to lay the unit out on its own (see the section on units at reduced size in the Synthesis and layout chapter).

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Parameter
     - Default
     - Meaning
   * - ``Entries``
     - ``UbtbEntries`` (64)
     - Entries, a power of two from 2 to 64. The pseudo-LRU tree has ``Entries`` - 1 bits, and ``rsp_o.entry`` is extended with zeros.
   * - ``HintWindows``
     - 1,024
     - Entries of the window hint array, a power of two. The array is indexed by the next log2(``HintWindows``) PC bits above bit 4 and tagged with the 4 bits above those.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 8 20 52

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - ``logic``
     - Clock and active-low asynchronous reset.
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
     - Training and window hints from S3, entry drop in a redirect cycle.

The unit asserts that at most one entry matches a lookup and a training, that it never hits while disabled, that its answer is known whenever a lookup fires, that a drop never comes with a training, that a taken hit never has its CFI before the start offset, and that the end offset and push bits of every training follow from the stored fields. ``make test-unit_pipe`` exercises the unit together with the pipeline (see the pipeline chapter).

Verification
------------

``make test-unit_ubtb`` builds ``sbp_ubtb`` with its testbench (``dv/unit/ubtb/tb_sbp_ubtb.sv``) and runs it on seeds 1 and 2 from random flop contents, with assertions on. The testbench holds two copies of the unit on the same ports, one at the package size (64 entries, 1,024 hint windows) and one with 4 entries and 256 hint windows. Its model, written from this chapter, keeps the entries, the replacement tree and the window hint array of each copy. In every cycle out of reset the whole answer of both copies is compared with the model, whether or not the lookup fires, and the run stops at the first difference with the cycle, the scenario and both answers. The directed scenarios below come first and are followed by 60,000 cycles of random traffic, in which a small pipeline model trains each block from S3 two cycles after its lookup. A cycle watchdog fails a run that passes 100,000 cycles (``+watchdog=N`` lowers the limit). A seed runs in about one second.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Scenario
     - Case
     - Checked
   * - power_on
     - Reset with random values on every port, then a lookup that fires and a training in the first cycle after reset
     - The lookup misses and answers the next window with every hint set, and the training is allocated to entry 0.
   * - fill_replace
     - 64 blocks trained in order, then 128 replacements, then hits and trainings in one cycle
     - Allocation to the lowest free entry, then victims in bit-reversed order (0, 32, 16, 48 and so on), twice. A hit that fires protects its entry, while a lookup that does not fire or that a disabled unit sees does not. A hit of entry 8 and a rewrite of entry 40 in one cycle leave the next victim below 32. An allocation in the cycle of a hit of the victim still replaces the victim.
   * - invalidate
     - Drops of held and absent blocks, and taken blocks whose target leaves the 1 MiB region
     - A dropped block misses, holes are filled lowest first, and a far-target block is invalidated and never allocated.
   * - hint_keep
     - Rewrites with and without hint bits, then a drop and a new allocation
     - A rewrite ORs its hints in, and an allocation starts from the training's hints.
   * - window_hints
     - Window writes with and without a training, reads at other offsets and 16 KiB, 32 KiB and 512 KiB away, and the enable cleared over a held block
     - All ones after reset. A write is read back by its own window and by the window 512 KiB away. The window 32 KiB away reads all ones until it writes the entry itself. A training without ``hint_valid`` writes nothing. A disabled unit answers the next window with the window's hints.
   * - shapes
     - 12 predictions with 2- and 4-byte CFIs of every kind before and at offset 15, pushes of 0 to 2 bits, and not-taken blocks with and without a straddle
     - End offset, straddle, push bits, target and CFI fields as Entry gives them.
   * - alias
     - Two start PCs that share the tag of a held taken block, one in its region and one in another
     - Both hit its entry, each target takes the lookup's address bits 47 to 20, and a training of the alias rewrites the shared entry.
   * - zero_bubble
     - A ring of 8 blocks with a straddling not-taken block and a fall-through block that is not held, with S1 loading the answer of its own cycle
     - One block a cycle, and every next PC equals the program's (198 taken blocks in 256 cycles).
   * - random
     - 112 blocks (tag aliases, windows 32 KiB and 512 KiB apart, far targets). Lookups fire in 85% of cycles, S3 trainings bring overrides, predecode drops come in 1.5% of cycles, the enable is cleared for 300 of every 4,000 cycles, and four resets come in mid-traffic, some asserted between clock edges
     - Every answer of both copies, and a training in the first cycle after each reset allocated to entry 0.

With seed 1 the run compares 121,834 answers over 38,890 lookups, 23,312 hits, 3,686 replacements (18,080 in the 4-entry copy), 16,710 rewrites, 12,862 S3 overrides, 630 drops and 12 resets. It fails when any of its minimum counts is not reached. The reset value of the tree and whether an invalidation touches its entry cannot be seen at the ports, and they are not checked. The testbench trains a block that is not taken only in the form S3 gives it, and it never drives a drop together with ``hint_valid``.
