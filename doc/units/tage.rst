TAGE direction predictor
========================

``sbp_tage`` predicts the direction of both branch slots of a block. It has a bimodal base of 16,384 two-bit counters and eight tagged tables, each of 512 sets of two ways, over global histories of 5, 10, 20, 40, 80, 160, 320 and 640 bits. A tagged entry covers a whole window and holds one counter per slot. The longest table that hits provides the prediction, and the next hitting table, or else the bimodal counter, is the alternate. The index and tag functions are in ``sbp_hash_pkg``, which the update engine also uses.

In this chapter *window* is ``pc[47:5]``, and table *t* counts from 0 (5 bits of history) to 7 (640 bits).

Lookup
------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S1
     - Indexes and tags are formed from ``lookup_i.pc`` and ``folds_i``. The bimodal bank holding the window is read with chip enable ``lookup_i.valid & lookup_i.en.bim``. In each tagged table *t*, the bank holding the set is read with ``lookup_i.valid & lookup_i.en.tage[t] & cfg_i.en_tage``.
   * - S2
     - The macros return the rows.
   * - S3
     - The rows, or their buffered copies (see `Buffered rows`_), are held in S3 flops. Tag match, provider and alternate selection and the slot counters are combinational. ``rsp_o`` and ``meta_o`` are valid during S3.

The slot offsets come from the BTB answer of the same block (``btb_rsp_i.slot[s].offset``) in S3. A block killed in S1 or S2 (``ctrl_i.kill_s1``, ``ctrl_i.kill_s2``) reads as a miss in every table in S3.

Bimodal base
------------

The base has one 32-bit row per window, with the counter of the instruction at offset *k* in bits ``[2k+1:2k]``. The rows are spread over four 256x32 macros.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Field
     - Function
     - Definition
   * - Bank
     - ``bim_bank``
     - ``window[1:0]``
   * - Row
     - ``bim_row``
     - ``window[9:2]``
   * - Counter
     - ``bim_counter``
     - ``row[2k+1:2k]`` for offset *k*

A counter predicts taken when it is 2 or 3. When the row was not read for the block, or a sweep is running in S3, both slots read the counter value 1 (weakly not taken).

Tagged tables
-------------

Each tagged table is two 256x64 macros. A row holds the two ways of a set, way *w* in bits ``[32w+31:32w]``.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Field
     - Function
     - Definition
   * - Index
     - ``tage_idx``
     - ``window[8:0] ^ rotr(window[17:9], t) ^ folds_i.idx[t]``, where ``rotr`` rotates the 9-bit value right by *t* places.
   * - Tag
     - ``tage_tag``
     - ``window[20:9] ^ window[32:21] ^ folds_i.tag[t]``
   * - Bank
     - ``tage_bank``
     - ``index[0]``
   * - Row
     - ``tage_row``
     - ``index[8:1]``

``folds_i`` must be the folded history that the block in S1 is predicted with, before its own push.

An entry (``tage_entry_t``) has these fields.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - ``pad``
     - 31:21
     - In way 0, bits 24:21 (``pad[3:0]``) hold the use-alt counter of the row. Every other pad bit is written as zero.
   * - ``valid``
     - 20
     - Entry allocated.
   * - ``tag``
     - 19:8
     - Partial tag.
   * - ``ctr[1]``
     - 7:5
     - Counter of slot 1.
   * - ``ctr[0]``
     - 4:2
     - Counter of slot 0.
   * - ``useful``
     - 1:0
     - Usefulness.

A counter is unsigned from 0 to 7 and predicts taken when it is 4 or more.

Provider and alternate
----------------------

In S3 a way matches when its table was read for the block, its ``valid`` bit is set, its tag equals the block's tag and no sweep is running. When both ways of a set match, way 0 is used. A table *hits* when a way matches.

Tables are named in metadata by an identifier: 0 is the bimodal base and *t* + 1 is tagged table *t*. The *provider* is the hitting table with the longest history. The *alternate* is the hitting table with the next longest history, or the bimodal base when only one table hits. With no tagged hit the provider identifier is 0 and the bimodal counter predicts alone.

For each slot *s*:

* The provider counter is ``ctr[s]`` of the provider's matching way. The provider is *new* for the slot when its ``useful`` is 0 and that counter is 3 or 4.
* The alternate direction is the top bit of ``ctr[s]`` of the alternate's matching way, or bit 1 of the bimodal counter when the alternate is the base.
* The *use-alt counter* is ``pad[3:0]`` of way 0 of the provider's row (4 bits, unsigned, cleared by the sweep). The alternate is used when the provider is new for the slot and the counter is 8 or more.
* The predicted direction is the bimodal counter when no table hits, the alternate direction when the alternate is used, and the provider's direction otherwise.

The use-alt counter is kept in the tagged row so that the update engine can train it in the same read-modify-write as the provider's counter. The update engine must keep way 0's ``pad[3:0]`` when it allocates into way 0.

Answer and metadata
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``rsp_o.taken[s]``
     - Predicted direction of slot *s*.
   * - ``rsp_o.from_tagged[s]``
     - A tagged table gave the direction (a provider exists, and the alternate is not used or is tagged).
   * - ``meta_o.bim_ctr[s]``
     - Bimodal counter of slot *s*, including the weak default.
   * - ``meta_o.hit[t]``
     - Table *t* hit.
   * - ``meta_o.hit_way[t]``
     - Way 1 of table *t* matched and way 0 did not. Zero when the table missed.
   * - ``meta_o.provider[s]``, ``meta_o.alt[s]``
     - Provider and alternate identifiers. Both slots carry the same values, because an entry covers both slots.
   * - ``meta_o.provider_ctr[s]``, ``meta_o.provider_useful[s]``
     - Provider's counter of slot *s* and its usefulness. Zero with no provider.
   * - ``meta_o.provider_new[s]``, ``meta_o.use_alt[s]``
     - Provider new for the slot, and the alternate used.
   * - ``meta_o.alt_taken[s]``
     - Alternate direction of slot *s*.
   * - ``meta_o.idx[t]``, ``meta_o.tag[t]``
     - Index and tag of table *t* for the block, for every table, including tables that were not read.

Note that ``bim_ctr`` is taken at the slot's offset even when the BTB has no valid slot there. On a BTB miss every offset is 0.

Bank ports
----------

The update engine has one request port per macro: ``bim_bank_req_i[b]`` for bimodal bank *b* and ``tage_bank_req_i[t][b]`` for bank *b* of tagged table *t*. A grant is asserted, combinationally, in a cycle where the request is valid, no S1 lookup reads that macro and no sweep is running. A granted read returns the row on ``data`` of the matching ``*_rdata_o`` in the next cycle, and the output holds until the macro is read again. A granted write lands at the end of the cycle. In the cycle after a lookup reads a macro, that macro's ``*_rdata_o`` also has ``lookup`` asserted and ``row`` set to the row the lookup read, both from flops loaded at the end of S1, so ``data`` is that row as the lookup saw it. In any other cycle ``lookup`` is clear. The update engine fills its buffer from these reads (see `Buffered rows`_). Because a lookup reads one bank per table, the other bank of the table stays free for updates in that cycle.

Sweep
-----

The bimodal and tagged macros are swept together, one row of every macro per cycle for 256 cycles. A sweep starts when reset is released and in the cycle after ``sweep_req_i``, and a request during a sweep restarts it. Every bimodal counter is written as 1 (weakly not taken), and every tagged row as zero. ``bim_sweep_busy_o`` and ``tage_sweep_busy_o`` are both high while the sweep runs. During that time no lookup reads a macro, every S3 answer sees no tagged hit and the weak bimodal default, and no update request is granted.

Power
-----

When ``cfg_i.en_tage`` is clear, the tagged tables are not read and the bimodal base predicts alone. The bimodal base has no enable of its own and is gated only by ``lookup_i.en.bim``. ``perf_sram_rd_bim_o`` counts the bimodal chip enable of a lookup (0 or 1) and ``perf_sram_rd_tage_o`` the tagged chip enables (0 to 8). Sweep and update accesses are not counted.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 35 8 57

   * - Port
     - Dir
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and active-low asynchronous reset.
   * - ``cfg_i``
     - in
     - Enables. Only ``en_tage`` is used.
   * - ``lookup_i``, ``folds_i``
     - in
     - S1 lookup and the folded history of the block.
   * - ``ctrl_i``
     - in
     - Stage control. Only ``kill_s1`` and ``kill_s2`` are used.
   * - ``fwd_i``
     - in
     - Buffered rows of the update engine. Only ``bim`` and ``tage`` are used.
   * - ``btb_rsp_i``
     - in
     - BTB answer in S3, for the slot offsets.
   * - ``rsp_o``, ``meta_o``
     - out
     - S3 answer and metadata.
   * - ``bim_bank_req_i``, ``bim_bank_gnt_o``, ``bim_bank_rdata_o``
     - in, out, out
     - Update ports of the bimodal banks.
   * - ``tage_bank_req_i``, ``tage_bank_gnt_o``, ``tage_bank_rdata_o``
     - in, out, out
     - Update ports of the tagged banks.
   * - ``sweep_req_i``, ``bim_sweep_busy_o``, ``tage_sweep_busy_o``
     - in, out, out
     - Sweep request and status.
   * - ``perf_sram_rd_bim_o``, ``perf_sram_rd_tage_o``
     - out
     - Lookup chip enables in the cycle.

Assertions
----------

The unit checks that a lookup reads at most one bank per tagged table, that no tagged table is read while ``cfg_i.en_tage`` is clear or for a table missing from ``lookup_i.en.tage``, that no grant is given on a macro a lookup reads or during a sweep, that no table hits during a sweep, that the update engine never offers one key in two buffer entries, that the alternate is always shorter than the provider, and that the sweep advances one row a cycle and ends after row 255.

Buffered rows
-------------

The update engine offers the rows held in its write-back buffers on ``fwd_i.bim`` (keyed by ``{bim_row, bim_bank}``, which equals ``window[9:0]``) and ``fwd_i.tage[t]`` (keyed by the 9-bit index). In S2, the block's key is compared with every valid entry, and on a match the S3 flops load the buffered row instead of the macro row. The comparison uses ``fwd_i`` as it is in the S2 cycle. The update engine must never offer one key in two entries of a buffer.

A row that the update engine is filling is not offered yet, so a lookup of that row in S2 uses the macro row. When the engine takes that macro output as its fill, the lookup and the buffer start from identical contents, and the buffered copy is offered from the next cycle.

Verification
------------

The testbench in ``dv/unit/tage`` (``make test-unit_tage``) runs on seeds 1, 2 and 3. It writes bimodal and tagged rows through the bank ports, aimed at a set of lookup contexts so that providers, tagged alternates and the use-alt rule all occur, and it kills blocks, masks tables and requests a sweep under traffic. It also offers buffered rows on ``fwd_i`` in every cycle, half of them keyed to the block in S2 and never one key twice. Every S3 answer and metadata field, grant, granted read, lookup read report and chip-enable count is compared with a reference model kept in the testbench. A seed fails when fewer than 2,000 buffered rows were taken by lookups that read the table.
