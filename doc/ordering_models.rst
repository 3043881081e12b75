Ordering models
===============

The memory-ordering protocol of a subchannel and the command-queue pipeline
that implements it are model-checked in Murphi with rumur. The models sit in
``dv/model`` and are run by ``dv/model/run_models.sh``, which generates each
verifier, compiles it with ``cc -O2 -mcx16`` and fails on any error or on a
model that runs past five minutes.

Both models use the smallest size at which requests collide: one line, two
host ports with one write-buffer slot each, two read entries and two write
entries, two merge-buffer slots, patrol-scrub reads and RAS write-backs. A
line is held as two halves. A full write sets both halves and a partial
write sets only the low half, so a read-modify-write that merges stale old
data leaves a wrong high half. Every host write gets a value from its port
and a generation bit that flips when its slot is released, so a read of a
reused slot returns a value that no request wrote.

Pipeline model
--------------

``cq_pipeline.m`` steps the queue one controller cycle per rule. The rule's
parameters are the environment's choices for that cycle: the insert (none,
read, scrub read, full or partial write from either port, RAS write-back),
the scheduler's pick (none or any entry), the forward grant and a merge
fill. Each cycle does the following, all against the state at the start of
the cycle:

* the write data of last cycle's WR tag is fetched and written to memory
* the head of the release queue is popped unless a forwarding read names
  its slot
* last cycle's pick is applied as a RD, an RMW RD or a WR, and a WR pushes
  its release record
* a granted forward completes and its read retires
* the insert compares its line with both tables
* the summaries the scheduler sees next cycle are registered

The scheduler may pick any entry whose registered summary has ``cas_ok``
set, except the entry it picked in the previous cycle, which it masks
itself. The window of finding 5 of the design review, a write inserted in
the cycle an older write to its line is picked, is part of the state space,
because the pick and the insert happen in the same rule.

Message model
-------------

``cq_messages.m`` drops the cycle and lets every unit act in any order. Host
ports fill a slot and are admitted (the B response is sent at insertion),
the queue issues any command whose dependencies allow it into an in-order
DRAM command queue, and the write datapath, merge fill, forward request,
forward completion, read data and slot release travel as separate
messages delivered in any order. Each message is kept with the identity it
refers to, and every receiver asserts that its state expects the message,
so a duplicate or a message for a freed entry is an error. Host traffic is
bounded to four operations per round. A round may start again only once
everything has drained, and memory must then hold the last write.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - How it is checked
   * - Ownership
     - A write-buffer slot stays held while a queued write, a forwarding read
       or a WR tag names it (an invariant of the pipeline model). A forward
       from a released slot, a release of a free slot, and a WR fetch of a
       freed write-buffer or merge slot are assertions in both models.
   * - Data
     - Every host read returns the youngest write inserted before it,
       whether it is served by a RD or by a forward. Once the queue has
       drained, memory equals the last write.
   * - Order
     - A WR or RMW RD that is applied must have no older write pending, and
       a WR no read waiting for it. Exactly one queued write of a line is the
       youngest. An order fault also shows up as a data error.
   * - Deadlock
     - rumur's stuttering deadlock detection. The drained state of the
       message model is left by starting a new round, so only a real hang
       is reported.

rumur's ``liveness`` property was tried on the pipeline model and did not
finish within five minutes, so it is not used.

Results
-------

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Run time
   * - ``cq_pipeline``
     - 1,105,752
     - 16,527,155
     - 104 s
   * - ``cq_messages``
     - 5,032,460
     - 15,659,451
     - 28 s

Run times are those of ``run_models.sh`` on an 8-core machine with the
verifier's default thread count. Both models report no error.

What the models leave out
-------------------------

The models do not cover row hits, bank events, age, urgency, classes,
retire accounting, rank status, reset, or the scheduler's policy beyond
"any legal pick". They hold one line, so the address compare is always a
match. The queues have two entries each and every port has one
write-buffer slot, so a port never has two writes in flight. The release
queue of the pipeline model is three deep. The message model treats
admission, insertion and the B response as one step and bounds traffic to
four host operations per round. The unit testbench of the command queue
checks row hits, urgency, retire accounting, reset in mid-traffic and the
full queue sizes against its own reference model.

Decisions
---------

The models fixed the following behaviour of ``qs_cmd_queue``.

#. An insert compares against the table at the start of its cycle. An entry
   that retires in the same cycle (its WR or RD is applied, or its forward is
   granted) counts as absent, because the insert could otherwise wait on a
   write that will never release it.
#. The writes to a line form a chain. A write records the youngest older
   write to its line, and that write is marked as having a younger one. A
   read records the next younger write, which waits for the read's RD. An
   insert therefore needs only one youngest write, and dependencies clear by
   index when the WR or RD is applied.
#. A read whose youngest older write is full is forwarded from that write's
   slot. A read whose youngest older write is partial waits for that WR and
   then issues a RD. Patrol-scrub reads never forward, because they have no
   reorder-buffer slot, so they wait like a read behind a partial write.
#. A write waits for every older read to its line, including reads that are
   forwarded.
#. A forwarding read is shown to the scheduler with ``valid`` clear, because
   it needs no command. A read waiting for a partial write shows ``valid``
   with ``cas_ok`` clear and ``rd_blocked`` set. On a write entry,
   ``rd_blocked`` means the write waits for an older read.
#. A write shows ``cas_ok`` clear in the cycle after its insert, because its
   links from older reads become visible to the dependency summary only
   then.
#. An RMW RD is offered only while at least two merge slots are free. One
   pick can be in flight before its allocation shows in the summary, so one
   of the 16 slots is held back.
#. A WR pushes a record (write-buffer slot, merge slot) into an 8-deep
   release queue. The head may be popped from the cycle after the push, so
   ``cq_hp_wbuf_rel`` and the merge slot are released two cycles after the
   tag at the earliest. The head waits while any forwarding read names its
   slot, and later records wait behind it. WRs are offered only while the
   queue will hold at most six records after the current cycle.
#. One forward request is held in a register.
   ``cq_fwd_wbuf_rd.valid`` is that request while ``ecc_cq_fwd_ready`` is
   set, and ``cq_ecc_fwd.valid`` is raised only in the cycle ``fwd_grant``
   is also set. The forward is complete in that cycle, so the ECC takes
   ``cq_ecc_fwd`` only when it is valid.

Counterexamples
---------------

.. list-table::
   :header-rows: 1

   * - Model
     - Trace
     - Resolution
     - Directed test
   * - pipeline
     - The release record of an RMW WR was pushed and popped in the tag
       cycle, so the merge slot was freed before the write datapath read it.
     - The release queue is popped before the push, so a record waits at
       least one cycle (decision 8).
     - ``test_release_timing`` and ``test_merge_pressure``, plus the
       testbench's check that no slot is released within two cycles of its
       tag.
   * - pipeline
     - With the same-cycle retirement bypass removed, a scrub read inserted
       in the cycle its youngest write's WR was applied waited for that
       write forever (deadlock).
     - Decision 1.
     - ``test_insert_on_retiring_write``
   * - messages
     - A new write took part in its own compare and marked itself as having
       a younger write, so a later read found no queued write and read stale
       data from DRAM.
     - The compare reads the table before the insert is written
       (decision 1).
     - ``test_same_cycle_waw``
   * - messages
     - Release records kept in the write entry were overwritten when the
       entry was reused before the datapath had fetched the old WR.
     - Release records live in their own queue, apart from the entries
       (decision 8).
     - ``test_release_backpressure``
   * - messages
     - With the forward check removed from the release as a deliberate
       fault, a forward read a released slot.
     - The release head waits while a forward names the slot (decision 8).
     - ``test_release_backpressure``
