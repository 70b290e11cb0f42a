ITTAGE indirect target predictor
================================

``sbp_ittage`` predicts the target of an indirect jump from the window address and the path history. It has three tagged tables of 128, 128 and 256 entries over the newest 8, 32 and 64 bits of path history, one entry per macro row. The longest hitting table provides the target. The index and tag functions are in ``sbp_hash_pkg``, which the update engine also uses.

In this chapter *window* is ``pc[47:5]``, table *t* counts from 0 (8 path bits) to 2 (64 path bits), and ``path_hist_i[0]`` is the newest path-history bit.

Lookup
------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S1
     - Indexes and tags are formed from ``lookup_i.pc`` and ``path_hist_i``. All three macros are read with chip enable ``lookup_i.valid & lookup_i.en.ittage & cfg_i.en_ittage``.
   * - S2
     - The macros return the entries.
   * - S3
     - The entries, or their buffered copies (see `Buffered entries`_), are held in S3 flops. Tag match, provider and alternate selection are combinational, and ``rsp_o`` and ``meta_o`` are valid during S3.

A block killed in S1 or S2 (``ctrl_i.kill_s1``, ``ctrl_i.kill_s2``) answers a miss in S3.

Index and tag
~~~~~~~~~~~~~

*fold(v, L, w)* is the *w*-bit value whose bit *j* is the XOR of ``v[i]`` over every *i* below *L* with *i* mod *w* = *j*. Let *L* be 8, 32 or 64 for tables 0, 1 and 2, and *w* the row width: 7, 7 and 8.

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Field
     - Function
     - Definition
   * - Index
     - ``itt_idx``
     - *fold(window, 2w, w)* ^ *fold(path_hist_i, L, w)*, zero-extended to 8 bits
   * - Tag
     - ``itt_tag``
     - ``window[16:8]`` ^ *fold(path_hist_i, L, 9)* ^ (*fold(path_hist_i, L, 8)* << 1), 9 bits

The row of table *t* is the low *w* bits of its index.

Entry layout
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 63
     - Entry allocated.
   * - ``tag``
     - 62:54
     - Partial tag.
   * - ``target``
     - 53:7
     - ``target[47:1]`` of the jump.
   * - ``conf``
     - 6:5
     - Confidence, 0 to 3.
   * - ``useful``
     - 4
     - Usefulness.
   * - ``pad``
     - 3:0
     - Written as zero, ignored.

Provider and alternate
----------------------

A table hits when it was read for the block, its entry is valid, the entry's tag equals the block's tag and no sweep is running. Tables are named by an identifier: 0 is none and *t* + 1 is table *t*. The provider is the hitting table with the longest path, and the alternate is the hitting table with the next longest path.

The answer is a hit when a provider exists. The predicted target is ``{target, 1'b0}`` of the provider, except when the provider's ``conf`` is 0 and an alternate exists, in which case the alternate's target is used.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``rsp_o.hit``
     - A provider exists.
   * - ``rsp_o.target``
     - Predicted target, zero with no provider.
   * - ``meta_o.provider``, ``meta_o.alt``
     - Provider and alternate identifiers.
   * - ``meta_o.hit[t]``
     - Table *t* hit.
   * - ``meta_o.provider_conf``, ``meta_o.provider_useful``
     - Provider's confidence and usefulness, zero with no provider.
   * - ``meta_o.idx[t]``, ``meta_o.tag[t]``
     - Index and tag of table *t* for the block, also when the tables were not read.

Bank ports
----------

The update engine has one request port per table (``bank_req_i[t]``). Its ``row`` field is 8 bits, and tables 0 and 1 use only bits 6:0. A grant is asserted, combinationally, in a cycle where the request is valid, no S1 lookup reads the tables and no sweep is running. A lookup reads all three macros, so it blocks all three ports. A granted read returns the entry on ``bank_rdata_o[t].data`` in the next cycle, and the output holds until the macro is read again. A granted write lands at the end of the cycle. In the cycle after a lookup, ``bank_rdata_o[t].lookup`` is asserted and ``bank_rdata_o[t].row`` holds the row the lookup read (bit 7 is zero for tables 0 and 1), both from flops loaded at the end of S1, so ``data`` is that entry as the lookup saw it. In any other cycle ``lookup`` is clear. The update engine fills its buffer from these reads (see `Buffered entries`_).

Buffered entries
----------------

The update engine offers the entries held in its write-back buffers on ``fwd_i.itt[t]``, keyed by the table's 8-bit index. In S2, the block's index is compared with every valid entry, and on a match the S3 flops load the buffered entry instead of the macro entry. The comparison uses ``fwd_i`` as it is in the S2 cycle. An entry that the update engine is filling is not offered yet, so a lookup in that cycle uses the macro entry, which is exactly what the engine installs when it fills from the lookup's read.

Sweep
-----

The sweep runs for 256 cycles, writing row *r* of table 2 in cycle *r* and row *r* of tables 0 and 1 in cycles 0 to 127. Every entry is written as zero, so it is invalid. A sweep starts when reset is released and in the cycle after ``sweep_req_i``, and a request during a sweep restarts it. ``sweep_busy_o`` is high while it runs, and during that time no lookup reads a macro, every answer is a miss and no update request is granted.

Power
-----

When ``cfg_i.en_ittage`` is clear, no macro is read for a lookup and every answer is a miss. ``perf_sram_rd_o`` counts the chip enables of a lookup in the cycle (0 or 3). Sweep and update accesses are not counted.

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
     - Enables. Only ``en_ittage`` is used.
   * - ``lookup_i``, ``path_hist_i``
     - in
     - S1 lookup and the newest 64 path-history bits.
   * - ``ctrl_i``
     - in
     - Stage control. Only ``kill_s1`` and ``kill_s2`` are used.
   * - ``fwd_i``
     - in
     - Buffered entries of the update engine. Only ``itt`` is used.
   * - ``rsp_o``, ``meta_o``
     - out
     - S3 answer and metadata.
   * - ``bank_req_i``, ``bank_gnt_o``, ``bank_rdata_o``
     - in, out, out
     - Update port of each table.
   * - ``sweep_req_i``, ``sweep_busy_o``
     - in, out
     - Sweep request and status.
   * - ``perf_sram_rd_o``
     - out
     - Lookup chip enables in the cycle.

Assertions
----------

The unit checks that no macro is read for a lookup while ``cfg_i.en_ittage`` is clear, that no grant is given in a lookup cycle or during a sweep, that no hit is answered during a sweep, that the update engine never offers one index in two buffer entries of a table, that the alternate is always shorter than the provider, and that the sweep advances one row a cycle and ends after row 255.

Verification
------------

The testbench in ``dv/unit/ittage`` (``make test-unit_ittage``) runs on seeds 1, 2 and 3. It writes entries through the bank ports, aimed at a set of lookup contexts, kills blocks, disables the unit and requests a sweep under traffic. It also offers buffered entries on ``fwd_i`` in every cycle, half of them for the index of the block in S2 and never one index twice in a table. Every S3 answer and metadata field, grant, granted read, lookup read report and chip-enable count is compared with a reference model kept in the testbench, except that the target and the provider's confidence and usefulness are compared only when a table hits. ``make test-unit_ittage_ports`` checks that they are zero without a provider (see the mutation testing chapter). A seed fails when fewer than 1,000 buffered entries were taken by lookups.
