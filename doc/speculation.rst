Speculation units
=================

Four units carry data speculation: the tag pool, the collapsed graph table
(CGT), the verification issue queue (VIQ) and the load-address predictor
(LAP). This note fixes their ports and the cycle in which each input acts, so
that the units and their testbenches can be written apart. The rules they
implement are in the replay protocol note. Where this note and that one
disagree, the replay protocol note decides and this note is corrected.

Widths used below: ``NUM_TAGS`` speculation tags (8 to 32, default 16),
``TAG_W`` = ceil(log2(``NUM_TAGS``)), 4 dispatch slots, 160 physical registers
(``PREG_W`` 8), 12 checkpoints (``CKPT_W`` 4, branch mask 12 bits), queue
depth ``DEPTH`` and ``NUM_PORTS`` select ports per queue. Every unit has
``clk`` and a synchronous active-low ``rst_n``. Vectors are ``NUM_TAGS`` bits
with bit *k* standing for tag *k*, and per-slot buses are packed with slot 0 in
the low bits.

Tag timing
----------

Every tag event is broadcast from flops of the tag pool, one cycle after the
request that caused it.

- In cycle *c* the VIQ slices raise ``verify_request`` and
  ``misspeculate_request`` bits. The pool registers their OR.
- In cycle *c+1* the pool drives ``tag_clear`` (verified or misspeculated)
  and ``tag_misspeculate`` (the misspeculated subset). Every holder clears
  the ``tag_clear`` columns from its vectors at the end of *c+1*, including
  every vector it writes in *c+1*. Rows and in-flight ops that hold a
  ``tag_misspeculate`` column in *c+1* are invalidated or killed in *c+1*.
- In cycle *c+2* the tag can be allocated again.

A tag is *verified* in the cycle in which ``tag_clear`` carries it without
``tag_misspeculate``. An issued row is removed (``remove_rows``) in the cycle
after its vector becomes empty or after its select, whichever is later, so
removal comes at most two cycles after the later of the row's select and the
verification of its last tag. A branch kill in cycle *k* acts before every
tag event of *k*: a tag whose owner is killed in *k* is dropped from
``tag_clear`` and ``tag_misspeculate`` in *k*, and killed rows raise no remove,
reissue or request.

Tag pool
--------

``ooe_tag_pool`` holds a free bit and the owner's branch mask for each tag. It
grants tags to the load slots of the rename stage in slot order, combinationally
from its free bits, so a later slot can get a tag that an earlier slot did not
ask for. A slot that finds no free tag gets no grant and goes on untagged.
Up to four tags are granted a cycle.

====================================  ====  ===================  ===================================================
port                                  dir   width                meaning
====================================  ====  ===================  ===================================================
``alloc_request``                     in    4                    slot is an accepted load that wants a tag
``alloc_br_mask``                     in    4 x 12               branch mask of each slot
``alloc_grant``                       out   4                    slot was given a tag this cycle
``alloc_tag``                         out   4 x ``TAG_W``        tag given to each granted slot
``free_count``                        out   ``TAG_W``\ +1        free tags at the start of the cycle
``verify_request``                    in    ``NUM_TAGS``         OR of the VIQ slices' verify requests
``misspeculate_request``              in    ``NUM_TAGS``         OR of the VIQ slices' misspeculate requests
``tag_clear``                         out   ``NUM_TAGS``         registered, tags resolving this cycle
``tag_misspeculate``                  out   ``NUM_TAGS``         registered, subset of ``tag_clear`` that failed
``owned``                             out   ``NUM_TAGS``         tag is allocated (for checkers and counters)
``kill_valid``, ``kill_mask``         in    1, 12                branch kill: frees the tags whose owner holds a bit
``resolve_mask``                      in    12                   branch resolve: clears the bits in the owner masks
``flush_valid``                       in    1                    commit-time flush: frees every tag
====================================  ====  ===================  ===================================================

The *k*-th requesting slot of a cycle gets the *k*-th lowest free tag, and
the slots past the number of free tags get none. In a kill or flush cycle the
pool grants nothing. A tag is owned from the end of its grant cycle to the end
of the cycle in which ``tag_clear`` carries it, its owner is killed, or a flush
comes. A flush drops every tag from ``tag_clear`` and ``tag_misspeculate`` in
its cycle, as a kill drops the tags of killed owners.

A request for a tag that is not owned, for a tag that ``tag_clear`` carries in
the same cycle, or both requests for one tag in one cycle, is an assertion
failure. The pool drops a request for a tag that is not owned, that resolves in
that cycle, or whose owner is killed or flushed in that cycle. A freed tag is
given out no earlier than the cycle after ``tag_clear`` carried it.

Collapsed graph table
---------------------

``ooe_cgt`` has one vector per architectural register and a copy of all 32 for
each checkpoint. Entry 0 is always empty. The rename stage reads it and writes
it in the same cycle.

For each accepted slot, ``source_vector`` is the OR of the entries of its valid
sources, seen after the writes of earlier slots of the same group (in-group
forwarding), and after the ``tag_clear`` of the cycle. The slot writes its
destination entry (when ``rd_valid`` and rd is not x0) with:

- its ``source_vector``, for an op that owns no tag;
- its ``source_vector`` with its own tag added, for a hit-speculated load;
- its own tag alone, for a predicted load, because its data comes from the
  predicted address and not from its base.

A checkpoint taken in a cycle holds the table as it is after every write of
that cycle, because a group ends with its first control op. A kill restores
the table from the killed checkpoint. ``tag_clear`` is applied to every entry,
every checkpoint, every write, every capture and every restore in its cycle.
A flush empties the table.

====================================  ====  ===================  ===================================================
port                                  dir   width                meaning
====================================  ====  ===================  ===================================================
``rename_valid``                      in    4                    slot is accepted by rename this cycle
``rename_rs1``, ``rename_rs2``        in    4 x 5 each           source registers
``rename_rs1_valid``, ``_rs2_valid``  in    4 each               source is read
``rename_rd``, ``rename_rd_valid``    in    4 x 5, 4             destination
``rename_own_valid``                  in    4                    slot owns a tag (granted this cycle)
``rename_own_tag``                    in    4 x ``TAG_W``        the tag
``rename_predicted``                  in    4                    the owning load is predicted (else hit-speculated)
``source_vector``                     out   4 x ``NUM_TAGS``     each slot's vector for its queue and VIQ rows
``checkpoint_valid``                  in    1                    take a checkpoint at the end of the cycle
``checkpoint_id``                     in    ``CKPT_W``           checkpoint to write
``kill_valid``, ``kill_checkpoint``   in    1, ``CKPT_W``        restore from this checkpoint (wins over rename)
``flush_valid``                       in    1                    empty the table and every checkpoint (wins)
``tag_clear``                         in    ``NUM_TAGS``         columns to clear this cycle
====================================  ====  ===================  ===================================================

``source_vector`` of a slot depends on the slot's own fields and earlier
slots only. In a kill or flush cycle the rename stage accepts nothing, and the
table ignores ``rename_valid`` and ``checkpoint_valid`` in such a cycle.

Verification issue queue
------------------------

``ooe_viq`` is one slice per issue queue, with one row for each row of its
queue. A row holds a valid bit, an issued bit, the op's vector, the
destination register, and for a tag-owning load its tag, an own-tag valid bit
and the memorization bit. For a branch it holds the checkpoint. A row that is
not issued evaluates only its invalidate term (for ``select_inhibit_rows``)
and the clear of its vector. An issued row with an empty vector and no own tag
evaluates nothing and is removed. An invalid row holds every flop.

The slice is written in the same cycle as its queue. The queue tells it which
row each slot went to (``insert_rows``), which rows were selected, and which
rows are killed, so that the slice never keeps a branch mask of its own.

====================================  ====  =========================  ===============================================
port                                  dir   width                      meaning
====================================  ====  =========================  ===============================================
``insert_valid``                      in    4                          slot is written into this queue
``insert_rows``                       in    4 x ``DEPTH``              one-hot row of each slot
``insert_vector``                     in    4 x ``NUM_TAGS``           the slot's vector before this cycle's clear
``insert_own_valid``                  in    4                          the slot owns a tag
``insert_own_tag``                    in    4 x ``TAG_W``              its tag
``insert_dst_valid``                  in    4                          the slot writes a physical register
``insert_dst_preg``                   in    4 x ``PREG_W``             that register
``insert_branch``                     in    4                          the slot is a control op with a checkpoint
``insert_checkpoint``                 in    4 x ``CKPT_W``             its checkpoint
``select_rows``                       in    ``DEPTH``                  rows selected this cycle (become issued)
``row_kill``                          in    ``DEPTH``                  rows emptied by a kill or flush this cycle
``tag_clear``                         in    ``NUM_TAGS``               from the tag pool
``tag_misspeculate``                  in    ``NUM_TAGS``               from the tag pool
``report_valid``                      in    1                          LSU check result of a tag-owning load
``report_pass``                       in    1                          pass (1) or fail (0)
``report_tag``                        in    ``TAG_W``                  the load's own tag
``remove_rows``                       out   ``DEPTH``                  rows the queue frees at the end of the cycle
``reissue_rows``                      out   ``DEPTH``                  rows whose no-request bit clears
``select_inhibit_rows``               out   ``DEPTH``                  rows holding a misspeculating tag, not selectable
``pending_rows``                      out   ``DEPTH``                  valid rows with a non-empty vector (cap gate)
``unavailable_pregs``                 out   160                        destination columns made unavailable this cycle
``verify_request``                    out   ``NUM_TAGS``               own tags to verify
``misspeculate_request``              out   ``NUM_TAGS``               own tags that failed
``branch_verified``                   out   12                         checkpoints whose branch row is removed
``branch_reissued``                   out   12                         checkpoints whose branch row is reissued
====================================  ====  =========================  ===============================================

Row rules, for a row that is valid and not killed in the cycle:

- Issue. ``select_rows`` sets the issued bit at the end of the cycle.
- Reissue. An issued row whose vector holds a ``tag_misspeculate`` column
  raises ``reissue_rows``, clears its issued and memorization bits, and puts
  its destination into ``unavailable_pregs``. ``select_inhibit_rows`` is
  raised for every valid row holding such a column, issued or not.
- Remove. An issued row whose vector is empty and whose own tag is resolved
  (or which owns none) raises ``remove_rows``. The vector and own-tag state
  are those at the start of the cycle, so the row is removed in the cycle
  after its last tag clears or after its select.
- Clear. The ``tag_clear`` columns are cleared from every row vector and from
  ``insert_vector`` at the end of the cycle. A row whose own tag is in
  ``tag_clear`` loses its own-tag valid bit.
- Check pass. A report with ``report_pass`` for the row's own tag verifies it
  (``verify_request``) when the row's vector is empty after this cycle's
  clear, and otherwise sets the memorization bit. A row with its memorization
  bit set and an empty vector raises ``verify_request`` for its own tag and
  clears the bit.
- Check fail. A report without ``report_pass`` raises
  ``misspeculate_request`` for the row's own tag and puts the row's own
  destination into ``unavailable_pregs`` in the same cycle. The row is not
  reissued by its own failure, because the load-store unit completes the load.
- Branch. Removal of a branch row raises its checkpoint in
  ``branch_verified``, and a reissue raises it in ``branch_reissued``.

Reports and the memorization bit:

- A report acts on the valid, issued row that holds ``report_tag`` as its
  own tag with the own-tag valid bit set. It is dropped when that row is
  killed in the cycle or is reissued in the cycle, because the load-store unit
  drops the report of an execution that a misspeculate kills.
- "Empty" in the check-pass and memorization rules means the row vector after
  this cycle's clear. A row that is reissued in the cycle raises no
  ``verify_request``.
- A row raises ``verify_request`` or ``misspeculate_request`` for its own tag
  at most once. The load-store unit sends one report per tag-owning
  execution, and a second report for one execution is an assertion failure.

Other outputs:

- ``pending_rows`` is the row state at the start of the cycle and is not
  gated by ``row_kill``.
- ``unavailable_pregs`` has bit *p* set for each reissued row and for the row
  of a failing report whose destination is valid and is *p*.
- ``insert_valid`` is already qualified by the cycle's kill and flush, and an
  insert always writes its row. ``row_kill`` acts on the rows that are valid
  at the start of the cycle.

A report for a tag that no valid row owns is dropped, because the load-store
unit drops the reports of killed executions. ``remove_rows`` and
``reissue_rows`` are never raised for one row in one cycle.

Load-address predictor
----------------------

``ooe_lap`` has 1,024 entries in four banks selected by pc bits 3:2, indexed
by pc bits 11:4 within a bank and tagged with pc bits 19:12. Each entry holds
a last address, a stride and its 2-bit confidence, and the context
component's next predicted address and its 2-bit confidence, which training
writes so that a lookup is one read. A 1,024-entry context table, indexed by a
hash of the recent addresses of the load, holds the address that followed
that history. Banks are one-read one-write arrays. The exact entry fields,
update rules, chooser and the way several in-flight instances of one load get
their own addresses are given in the next section.

====================================  ====  ===================  ===================================================
port                                  dir   width                meaning
====================================  ====  ===================  ===================================================
``lookup_valid``                      in    4                    slot holds a load, pc from the decode-buffer register
``lookup_pc``                         in    4 x 64               its pc
``predict_valid``                     out   4                    next cycle: a confident prediction
``predict_addr``                      out   4 x 40               next cycle: the predicted address
``lookup_accept``                     in    4                    next cycle: rename took the prediction for that slot
``train_valid``                       in    1                    a load completed with its computed address
``train_pc``                          in    64                   its pc
``train_addr``                        in    40                   its address
``flush_valid``                       in    1                    commit-time flush (in-flight instance state)
====================================  ====  ===================  ===================================================

Predictor operation
-------------------

A lookup reads one entry in the cycle of ``lookup_valid`` and answers in the
next cycle, which we call the predict cycle. A training reads its entry, reads
the context table and writes both back over three cycles. Each bank is a
one-read one-write array with a registered read. Its one read port serves
either one lookup or the training, and its write port serves the training.

Entry
~~~~~

An entry is found by bank ``pc[3:2]`` and index ``pc[11:4]``, and hits when
its valid bit is set and its tag equals ``pc[19:12]``. Below, *A* is
``train_addr``, *E* the entry before the training and sext() a sign extension
to 40 bits. All address arithmetic is modulo 2^40.

=================  =====  ===========================================================
field              bits   contents
=================  =====  ===========================================================
valid              1      entry holds a load (flop, the rest is in the array)
tag                8      ``pc[19:12]``
last               40     address of the last trained instance
stride             16     signed stride, in bytes
stride_conf        2      stride confidence
history            10     hash of the recent addresses of the load
ctx_valid          1      ``ctx_addr`` came from a written context slot
ctx_addr           40     context component's next prediction
ctx_conf           2      context confidence
chooser            2      2 or 3 prefers the context component
=================  =====  ===========================================================

The array holds the 121 bits after the valid bit. The context table has 1,024
slots of a 40-bit address, each with a valid bit in a flop. Two functions of 10
bits are used:

- fold(*A*) = *A*\[11:2] ^ *A*\[21:12] ^ *A*\[31:22] ^ {2'b00, *A*\[39:32]}
- slot(*H*, pc) = *H* ^ pc[11:2], the context table slot for history *H*

Lookup
~~~~~~

In the predict cycle a slot that was granted its bank read and hits its entry
forms the stride address and, when allowed, the context address.

- The stride base and stride come from the slot's in-flight record (below) if
  one matches ``pc[19:2]``, and otherwise from *E*.last and *E*.stride. The
  stride address is base + sext(stride).
- The stride component is ready when *E*.stride_conf >= 2.
- The context component is ready when *E*.ctx_valid is set, *E*.ctx_conf >= 2
  and no in-flight record matches, because the entry's context prediction is
  only for the instance after the last trained one.
- The context address is chosen when the context component is ready and
  either *E*.chooser >= 2 or the stride component is not ready.

``predict_valid`` is raised when the slot was granted, hits, and one component
is ready. ``predict_addr`` is the chosen address. It is meaningful only with
``predict_valid``.

Bank grants in the lookup cycle:

- A training whose ``train_pc[3:2]`` selects the bank takes the read port, so a
  training never waits. Lookups of that bank get no prediction.
- Otherwise the lowest slot with ``lookup_valid`` in the bank is granted and
  later slots in the same bank get no prediction. A repeated pc in the group
  therefore predicts only in its first slot.
- A lookup made in a flush cycle gives no prediction.

In-flight instances
~~~~~~~~~~~~~~~~~~~

Eight in-flight records in flops give each instance of a load in flight its
own address. A record holds a valid bit, the key ``pc[19:2]`` (18 bits), the
speculative last address (40 bits) and the stride (16 bits). Rename raises
``lookup_accept`` in the predict cycle for every looked-up slot that it
renames, whether or not it takes the prediction, so that every instance is
counted. An accept for a slot whose ``lookup_valid`` was low is ignored.

For an accepted slot, the instance address is the address the slot predicted
or would have predicted (the chosen address above, also when
``predict_valid`` is low). At the end of the predict cycle:

- If a record matches the slot's key, its speculative last address becomes the
  instance address. For such a slot the instance address is always the
  record's speculative last address plus its stride, whether or not the slot
  was granted or hit. Only the lowest accepted slot that matches a record
  updates it, because rename never renames two instances of one load in a
  cycle.
- If no record matches and the slot was granted and hit, a record is
  allocated with the key, the instance address and *E*.stride. Allocations take
  records in ring order from a pointer that advances by one for each, in slot
  order. An allocation replaces whatever the record held, and wins over an
  update or a free of that record in the same cycle.
- A granted slot that missed its entry and has no record changes nothing.

A training frees the record that matches ``train_pc[19:2]`` in its write cycle
(T2 below) when:

- the training does not follow the stride (the entry missed, or *A* differs
  from *E*.last + sext(*E*.stride)), or
- *A* equals the record's speculative last address, so every counted instance
  has trained, unless an accept updates that record in the same cycle.

A flush clears every record and sets the ring pointer to 0 at the end of its
cycle. Accepts in a flush cycle are ignored. The predictor sees no branch kill.
An accepted instance that is killed leaves its record one stride ahead, so
later instances of that load are predicted one stride too far until a
training frees the record.

Training
~~~~~~~~

``train_valid`` can be raised in every cycle, and trainings are taken in
order without backpressure. Trainings of one load are expected in program
order, because an out-of-order pair looks like a broken stride.

======  ==============================================================================
cycle   action
======  ==============================================================================
T0      ``train_*`` arrive. The entry's bank read port reads the entry.
T1      The entry is known. The new entry is formed except its context fields, and
        the context table's read port reads slot(new history, pc).
T2      The context slot is known. The entry is written, its valid bit is set, the
        context table slot(*E*.history, pc) is written with *A*, and in-flight
        records are freed.
======  ==============================================================================

A training whose T0 is cycle *t* is seen by lookups made in cycle *t*\+2 or
later, whose predictions come out in *t*\+3. Every training sees the complete
result of every earlier training, whatever the gap between them, through
bypasses from T2 and from the write of the cycle before. The result is the
same as applying trainings one at a time in order.

New entry on a hit:

=================  =============================================================================
field              new value
=================  =============================================================================
last               *A*
stride             kept when the stride holds (*A* = *E*.last + sext(*E*.stride)), else
                   *A* - *E*.last when that fits in 16 signed bits, else 0
stride_conf        *E*.stride_conf + 1 (saturating at 3) when the stride holds, else 0
history            {*E*.history[7:0], 2'b00} ^ fold(*A*)
ctx_valid          valid bit of context slot slot(new history, pc)
ctx_addr           that slot's address, or 0 when it is not valid
ctx_conf           0 when that slot is not valid, else *E*.ctx_conf + 1 (saturating) when
                   *E*.ctx_valid is set and *E*.ctx_addr = *A*, else 0
chooser            +1 (saturating at 3) when only the context address was right, -1
                   (saturating at 0) when only the stride address was right, else kept
=================  =============================================================================

Here "the context address was right" means *E*.ctx_valid is set and
*E*.ctx_addr = *A*, and "the stride address was right" means the stride holds.
On a hit the context table slot slot(*E*.history, pc) is written with *A*
and marked valid before the new context fields are read, so a training whose
old and new slots are the same reads *A*.

On a miss the entry is replaced: tag from ``train_pc``, last *A*, stride 0,
stride_conf 0, history fold(*A*), the context fields read from slot(fold(*A*),
pc) as above with ctx_conf 0, and chooser 1. The context table is not written
on a miss.

Reset and flush
~~~~~~~~~~~~~~~

Reset clears every entry valid bit, every context slot valid bit, every
in-flight record, the ring pointer and the lookup and training pipeline
registers. Array contents are not reset and are only used under a valid bit.
The first lookup after reset gives no prediction, and a training in the first
cycle after reset is taken. ``flush_valid`` clears only the in-flight records,
the ring pointer and the lookup in its cycle. It does not stop a training in
progress.
