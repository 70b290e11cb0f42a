Main BTB
========

``sbp_btb`` holds 4,096 entries in 1,024 sets of four ways. An entry describes one 32-byte window and holds up to two branch slots, a 12-bit partial tag and the kind hints of the window. A set is one 256-bit row, and the rows are spread over four 256x256 macros (banks). Far targets are kept in a separate 256-entry target table made of two 128x64 macros, one per slot, which is read in parallel with the BTB. The index, tag and target functions below are implemented once in ``sbp_hash_pkg``, and the update engine uses the same functions.

In this chapter *window* is ``pc[47:5]`` and *offset* is ``pc[4:1]``.

Lookup
------

A lookup follows the stages of the prediction pipeline.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S1
     - The bank and row are formed from ``lookup_i.pc``. The BTB bank is read with chip enable ``lookup_i.valid & lookup_i.en.btb & cfg_i.en_btb``. Both target-table banks are read with ``lookup_i.valid & lookup_i.en.tgt & cfg_i.en_btb``.
   * - S2
     - The macros return the row. The upper target bits are prepared (see `Target formation`_).
   * - S3
     - The row (or its buffered copy, see `Buffered rows`_), the two target entries and the prepared values are held in S3 flops. Tag match, way select, slot filter and target select are combinational, and ``rsp_o`` and ``meta_o`` are valid during S3.

A block killed in S1 (``ctrl_i.kill_s1``) or in S2 (``ctrl_i.kill_s2``) answers a miss in S3. A block that was not read (chip enable low) also answers a miss.

Index and tag
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Field
     - Function
     - Definition
   * - Set
     - ``btb_set``
     - ``window[9:0]``
   * - Bank
     - ``btb_bank``
     - ``window[1:0]``
   * - Row
     - ``btb_row``
     - ``window[9:2]``
   * - Tag
     - ``btb_tag``
     - Bit *j* is the XOR of ``window[10+i]`` over every *i* from 0 to 32 with *i* mod 12 = *j*.

Row layout
~~~~~~~~~~

Way *w* occupies row bits ``[64w+63:64w]`` as one ``btb_way_t``. Its fields, from the top bit down, are as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - ``pad``
     - 63:61
     - In way 0, the tree pseudo-LRU state of the set, written only by the update engine. Lookups ignore it. Unused in ways 1 to 3.
   * - ``valid``
     - 60
     - Entry holds a window.
   * - ``tag``
     - 59:48
     - Partial tag of the window.
   * - ``slot[1]``
     - 47:26
     - Second slot.
   * - ``slot[0]``
     - 25:4
     - First slot.
   * - ``hints``
     - 3:0
     - ``has_cond`` (3), ``has_ind`` (2), ``has_far`` (1), ``has_load`` (0).

A slot (``btb_slot_t``) is ``valid`` (21), ``offset`` (20:17), ``kind`` (16:14, a ``cfi_kind_e``), ``rvc`` (13), ``far`` (12) and ``near`` (11:0). The update engine keeps the valid slots of an entry in increasing offset order, so slot 0 has the lower offset when both are valid.

Tag match and answer
~~~~~~~~~~~~~~~~~~~~

A way matches when the block was read, no sweep is running, its ``valid`` bit is set and its tag equals ``btb_tag(pc)``. At most one way should match. If several do, the lowest way is used and the assertion ``WayMatchOneHot_A`` fires. The answer is formed from the matching way.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``rsp_o.read``
     - The block's lookup read the BTB macros, and no sweep is running in its S3 cycle. A clear bit means that the answer is a miss that no read produced.
   * - ``rsp_o.hit``, ``meta_o.hit``
     - A way matched.
   * - ``rsp_o.way``, ``meta_o.way``
     - Matching way (0 on a miss).
   * - ``rsp_o.hints``
     - Hints of the matching way, zero on a miss.
   * - ``rsp_o.slot[s]``
     - Slot *s* of the matching way, in its own position. ``valid`` is cleared when the slot's offset is below the start offset ``pc[4:1]`` of the block, because the block starts after that branch. On a miss every field is zero.
   * - ``rsp_o.target[s]``
     - Target of slot *s*.
   * - ``rsp_o.target_valid[s]``
     - Slot *s* is valid and has a target. A near slot has a target when its ``near`` is not zero, and a far slot when its target-table entry confirms (see `Target formation`_). ``rsp_o.target[s]`` has no meaning when this bit is clear.

Note that slots are not compacted. When slot 0 lies before the start offset and slot 1 does not, the answer has only ``slot[1].valid`` set.

Target formation
~~~~~~~~~~~~~~~~

A near slot stores the signed halfword distance from the branch to its target, so the target is ``branch + 2 * sext(near)`` with ``branch = {window, offset, 1'b0}``. The reach is -4,096 to +4,094 bytes.

A near slot whose ``near`` is zero has no target, and ``target_valid`` is clear for it whatever its kind. The update engine stores a distance of zero for a CFI that has no target yet, such as a return or a conditional branch that has never been taken. Without this rule such a slot would answer its own address as a valid target, and the pipeline would predict a return with an empty or disabled return stack, or a conditional that TAGE predicts taken, as a jump to itself. The cost is that a CFI whose target is its own address (a one-instruction loop) is never predicted taken and is mispredicted every time it is taken. The zero test is made on the stored ``near`` of every way in S3, in parallel with the tag match, and only its result passes through the way select.

To keep a 48-bit adder out of S3, the target is split at bit 13. In S2, ``pc[47:13]``, ``pc[47:13] + 1`` and ``pc[47:13] - 1`` are computed once for the block. In S3, every way adds its slot's ``near`` to ``{pc[12:5], offset}`` in parallel with the tag match, which gives the low target bits ``[12:1]`` and a carry *c*. The upper bits are then chosen per slot:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - ``near[11]``
     - *c*
     - ``target[47:13]``
   * - 0
     - 0
     - ``pc[47:13]``
   * - 0
     - 1
     - ``pc[47:13] + 1``
   * - 1
     - 0
     - ``pc[47:13] - 1``
   * - 1
     - 1
     - ``pc[47:13]``

A far slot (``far`` set) takes its target from the target table. Slot *s* uses target-table bank *s*.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Field
     - Function
     - Definition
   * - Row
     - ``tgt_row``
     - Bit *j* is the XOR of ``window[i]`` over every *i* from 0 to 42 with *i* mod 7 = *j*.
   * - Tag
     - ``tgt_tag``
     - Bit *j* is the XOR of ``window[i]`` over every *i* from 0 to 42 with *i* mod 15 = *j*.

A target entry (``tgt_entry_t``) is ``valid`` (62), ``tag`` (61:47) and ``target`` (46:0, holding ``target[47:1]``). Bit 63 of the macro word is written as zero and ignored. The far target is ``{target, 1'b0}``, and it is valid only when the entry's ``valid`` bit is set, its tag equals ``tgt_tag(pc)`` and the target table was read for the block. A far slot whose entry does not confirm stays valid with ``target_valid`` clear.

A 4-byte CFI at offset 15 (``rvc`` clear) straddles into the next window. Its slot and target are formed in the same way as any other slot, from ``branch = {window, 4'hf, 1'b0}``.

Bank ports
----------

The update engine has one request port per macro: ``bank_req_i[b]`` for BTB bank *b* and ``tgt_bank_req_i[s]`` for target-table bank *s*. A request carries ``valid``, ``write``, ``row`` and ``wdata``.

* ``bank_gnt_o[b]`` is asserted in the cycle of the request when ``bank_req_i[b].valid`` is set, no S1 lookup reads bank *b* in that cycle and no sweep is running. The grant is combinational.
* ``tgt_bank_gnt_o[s]`` follows the same rule. A target-table lookup reads both banks, so it blocks both.
* A granted read returns the row on ``bank_rdata_o[b].data`` (or ``tgt_bank_rdata_o[s]``) in the next cycle. The output holds until that macro is read again, by a lookup or by a later granted read.
* ``bank_rdata_o[b].lookup`` is asserted in the cycle after a lookup read bank *b*, and ``bank_rdata_o[b].row`` then holds the row that the lookup read. Both come from flops loaded at the end of S1, so in that cycle ``data`` is exactly that row as the lookup saw it. In any other cycle ``lookup`` is clear and ``row`` has no meaning. The update engine uses this to fill its buffer from a lookup's read (see `Buffered rows`_).
* A granted write is written at the end of the cycle. A lookup of the same row in a later cycle sees the new contents.

The lookup always wins the bank, so an update read or write never shares a cycle with a lookup on one macro.

The grant and the choice between sweep, lookup and update at each macro are made by ``sbp_bank_port``, which the TAGE and ITTAGE units use as well. The three units were moved onto that module from their own copies of the logic. The move was checked by the unit and top-level tests and the module has its own proof (``bank_port``, see the Verification chapter), but no equivalence check was run against the earlier RTL.

Sweep
-----

The sweep clears every row of every macro. It starts when reset is released and again in the cycle after ``sweep_req_i`` is asserted, and a request during a sweep restarts it from row 0. It writes row *r* of all four BTB banks in sweep cycle *r* (0 to 255) and row *r* of both target-table banks in cycles 0 to 127. ``sweep_busy_o`` is high from the first sweep cycle to the last, which makes a sweep 256 cycles long. While it is high, no lookup reads a macro, every S3 answer is a miss with ``rsp_o.read`` clear (even for a block read before the sweep started), and no update request is granted. A cleared row is all zeros, so every way is invalid.

Power
-----

When ``cfg_i.en_btb`` is clear, no macro of the unit is read for a lookup and every answer is a miss. ``perf_sram_rd_o`` counts the chip enables raised for lookups in the cycle: 1 for the BTB bank and 2 for the target table, so 0, 1 or 3. Sweep and update accesses are not counted.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and active-low asynchronous reset.
   * - ``cfg_i``
     - in
     - Enables. Only ``en_btb`` is used.
   * - ``lookup_i``
     - in
     - S1 lookup (``valid``, ``pc``, ``en.btb``, ``en.tgt``).
   * - ``ctrl_i``
     - in
     - Stage control. Only ``kill_s1`` and ``kill_s2`` are used.
   * - ``fwd_i``
     - in
     - Buffered rows of the update engine. Only ``btb`` is used.
   * - ``rsp_o``, ``meta_o``
     - out
     - S3 answer and the metadata stored with the FTQ entry.
   * - ``bank_req_i``, ``bank_gnt_o``, ``bank_rdata_o``
     - in, out, out
     - Update port of each BTB bank. ``bank_rdata_o`` is a ``btb_bank_rsp_t`` (``lookup``, ``row``, ``data``).
   * - ``tgt_bank_req_i``, ``tgt_bank_gnt_o``, ``tgt_bank_rdata_o``
     - in, out, out
     - Update port of each target-table bank.
   * - ``sweep_req_i``, ``sweep_busy_o``
     - in, out
     - Sweep request and status.
   * - ``perf_sram_rd_o``
     - out
     - Lookup chip enables in the cycle.

Assertions
----------

The unit checks with concurrent assertions (``+define+SBP_ASSERT_ON``) that at most one way matches, that a miss answers way 0 and all-zero slots, that no macro is read for a lookup while ``cfg_i.en_btb`` is clear, that no grant is given on a bank or target-table bank that a lookup reads or during a sweep, that the update engine never offers one set in two buffer entries, that no hit is answered during a sweep, that a near slot never answers its own address as a valid target, and that the sweep advances by one row a cycle and ends after row 255.

Buffered rows
-------------

The update engine keeps recently updated BTB rows in its write-back buffer and offers them on ``fwd_i.btb``. In S2, the block's set is compared with every valid entry of ``fwd_i.btb``. On a match, the S3 flops load the buffered row instead of the macro row. The comparison uses ``fwd_i`` as it is in the S2 cycle, so a row that changes in the buffer after the block's S2 cycle is seen only by later blocks. The update engine must never offer one set in two entries. The target table has no buffered copy.

A row that the update engine is filling is not offered yet, so a lookup of that row in S2 uses the macro row. When the engine takes that same macro output as its fill (``bank_rdata_o[b].lookup`` with a matching row), the lookup and the buffer start from identical contents, and the buffered copy is offered from the next cycle.

Known limitations
-----------------

A far slot that moves from one slot position to the other keeps no target (see the update engine chapter, BTB). The target table's bank of its new position can still hold a valid entry written for another far CFI of the same window, and the entry's tag covers only the window, so the moved slot answers that CFI's target until the slot is taken and its own target is written. A slot whose kind changes at one offset, through a partial tag alias or new code at the same address, keeps the distance of the old slot when the new CFI carries no target, and answers the old target. Both cost a misprediction and corrupt nothing. A CFI that jumps to itself is never predicted taken (see `Target formation`_).

Verification
------------

The testbench in ``dv/unit/btb`` (``make test-unit_btb``) runs on seeds 1, 2 and 3. It writes rows and target entries through the bank ports, offers buffered rows on ``fwd_i``, kills blocks in S1 and S2, disables the unit, and requests sweeps under traffic. Eight of the sweeps start from idle, so that blocks read just before the start are answered during the sweep, and at least four such answers are required. Every S3 answer with its read flag, target, grant, granted read, lookup read report (``lookup``, ``row`` and ``data`` of ``bank_rdata_o``) and chip-enable count is compared with a reference model kept in the testbench, and after the last sweep every row is read back as zero. One random slot in eight is written with a distance of zero. A directed case then writes rows that pair a zero-distance near slot of each kind with a non-zero one, in both slot positions and from several start offsets, and checks that only the non-zero slot answers a target.
