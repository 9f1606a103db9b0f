Context pipeline model
======================

The lookup and context pipeline is checked as a Murphi model, cycle by cycle, at the smallest sizes at
which requests collide. The model holds the key table, the in-flight table, the stash, the state
table, the forwarding window, the sweep pointer and its pending invalidate, and a sequential reference
advanced in arrival order. ``make model`` generates each run with rumur, compiles it with
``cc -O2 -mcx16`` into ``build/model`` and fails on any error or violated property. It runs outside
CI.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``dv/model/pmap_ctx_pipeline.m``
     - Lookup and context pipeline. Its constants select the size of each run.
   * - ``dv/model/pmap_ctx_timeout.m``
     - One entry under the touch and sweep rules, to check the timeout bound.
   * - ``dv/model/model.mk``
     - The ``model`` target. Each pipeline run is the pipeline file with some constants replaced.

Modelled pipeline
-----------------

One rule firing is one enabled cycle. In it the slot reaching S19 holds a packet, a decompression IR,
a maintenance operation (control insert, delete or readout, or a sweep invalidate) or nothing. Slots
follow a frame of four cycles with one maintenance slot, and a packet may take any other slot
because lending lets either port use it. Within a cycle the model acts in this order.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Step
     - Action
   * - Time
     - The sweep pointer advances one location, and the epoch advances when it wraps.
   * - Sweep visit
     - The location (and the stash entry whose position it is) is compared on the key-table word
       overlaid with the in-flight table. An entry at its expiry epoch times out, and its timeout is
       counted. An entry found
       valid at or past its expiry is written to the pending invalidate register if the register is
       free.
   * - S19
     - The lookup reads the key table as a read issued at S16 returns it at S18, overlaid with the
       in-flight writes newest first, stash included. It hits, learns into the first free way and
       then the first free stash entry, or passes with no room. The write it decides (insert, IR
       rewrite, touch, delete or invalidate) enters the in-flight table. The same decision is made on
       the sequential reference and the two must agree.
   * - S20 to S22
     - The in-flight table, one write per cycle. A write leaves it when it reaches the key table, in
       time for the first read issued after it.
   * - S24
     - A learned packet takes the none state. Any other takes the newest state among the older
       packets of its context at S26 to S28, or else the state RAM word.
   * - S25
     - The packet takes the result of the packet now at S26 (at S25 in the previous cycle) when it is
       of the same context and this packet did not learn. It applies its update, which must equal the
       sequential reference, and issues its state write.
   * - S26 to S28
     - Forwarding sources. A write reaches the state RAM when its packet leaves S28, so it is seen by
       reads issued after it at S25.

The state path is retimed by four cycles onto the positions that hold S20 to S24 of the key path, so
an item occupies five positions instead of nine. Nothing in the state path depends on the time, so
no interleaving changes.

Context state is a counter of applied packets modulo 2 with one extra garbage value. The state RAM
starts as garbage. A packet adds one, a learning packet starts from none, an IR sets the state as a
whole and a control insert resets it to none. When an entry dies (delete, timing-out visit) its state
word is replaced by garbage once every older packet has read it, together with the writes still in
flight for it, because a correct design never reads a dead entry's state again. Any read of it
therefore fails the data check.

Runs
----

Keys in one bucket are a symmetric scalarset. The epoch is held relative to the current one, and
every past epoch folds into one value. Every run uses a frame of four cycles, a pass of one cycle per
table location and a stash entry ``i`` visited at position ``i x (locations / stash entries)``.

.. list-table::
   :header-rows: 1
   :widths: 16 14 8 8 10 26 18

   * - Run
     - Buckets x ways
     - Stash
     - Keys
     - Timeout (epochs)
     - Traffic
     - Drain liveness
   * - ``pipeline_ways``
     - 1 x 2
     - 1
     - 4
     - 2
     - packets, control
     - checked
   * - ``pipeline_short``
     - 1 x 2
     - 1
     - 4
     - 0
     - packets, control
     - checked
   * - ``pipeline_rewrite``
     - 1 x 2
     - 1
     - 3
     - 1
     - packets, IRs, control
     - not checked
   * - ``pipeline_buckets``
     - 2 x 1
     - 1
     - 2 + 2
     - 2
     - packets, control
     - not checked
   * - ``timeout``
     - one entry
     - 
     - 
     - 0 to 3
     - touches at any cycle
     - 

The ways run fills both ways and the stash and then passes with no room. The buckets run shares the
stash between two buckets. The rewrite run gives each key word a static-field bit that every IR on a
live key flips, so a younger packet that reads an older word is seen. The short run lets an entry
expire within the forwarding window, which is the only way a learning packet can follow a same-context
packet by one cycle. The timeout model runs a pass of eight locations with the entry at every position.
Control traffic is inserts, deletes and readouts in maintenance slots, alternating with sweep
invalidates when both wait. The drain liveness needs a serial pass over the whole state graph after
the search, so it runs only where that pass is short.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Meaning
   * - Lookup equals the reference
     - At every S19 the decision (context, learned bit, write) on the pipeline view
       equals the decision on the sequential reference, and in every state each location's view
       equals the reference word.
   * - One live place per key
     - No key is live in two locations, counting in-flight words.
   * - Own bucket or stash
     - Every valid entry sits in a way of its own bucket or in the stash.
   * - Unexpected write
     - A key-table write finds in the key table exactly the word its S19 decision was made on.
   * - State equals sequential processing
     - Every S25 update and every readout equals the reference, and with the pipeline empty every
       live context's state RAM word equals it.
   * - Timeouts
     - An entry is expired in the lookup exactly when its timing-out visit has happened, it times out
       once per touch, and that visit counts a timeout exactly when the reference times the entry
       out. Only a timed-out entry is invalidated or learned over, and the sweep never passes an
       expired entry while its register is free.
   * - Drain liveness
     - From every state the pending invalidate can be sent and every expired entry cleared.
   * - Order
     - Every packet leaves at its fixed latency, one item per cycle, so each port keeps its order.
   * - Timeout bound
     - An entry is never expired before ``T`` passes after its last touch and always expired
       ``T + 1`` passes after it.

Deadlock is checked as the drain liveness and the fixed latency. Nothing in the model waits except
the pending invalidate, because every pipeline item and in-flight write leaves after a fixed number
of cycles.

Results
-------

Measured with ``make model`` on an eight-core machine shared with other builds. Times are those of
the verifier alone. Generating and compiling all five takes about a minute more.

.. list-table::
   :header-rows: 1
   :widths: 24 22 22 14

   * - Run
     - States
     - Rules fired
     - Time (s)
   * - ``pipeline_ways``
     - 1,549,611
     - 6,104,759
     - 267
   * - ``pipeline_short``
     - 17,222
     - 68,474
     - 4
   * - ``pipeline_rewrite``
     - 5,155,717
     - 27,429,352
     - 480
   * - ``pipeline_buckets``
     - 4,928,972
     - 20,143,223
     - 410
   * - ``timeout``
     - 8,740
     - 17,480
     - 0

No run reports an error. The model counts a timeout at the sweep visit that times the entry out,
as the block does. The times were taken with the machine at a load of 10 to 20.

What the model leaves out
-------------------------

* The full sizes (four ways of 4,096 buckets, 32 stash entries) and per-way hashing. With one way or
  one bucket the candidate locations are the same under either hash. A two-by-two table is not run,
  because with three keys it uses either the stash or the second bucket, never both.
* Ports beyond the slot a packet takes. The lookup and the context engine never see the port.
* S0 to S15 and S29 to S48, which are fixed delays. A sweep invalidate reaches S19 in the first
  maintenance slot after it is recorded, without the 19 cycles it takes in the block, which only
  matters when a pass is shorter than the pipeline.
* The epoch wrap. Past epochs are folded, so the model cannot revive an entry. The margin is
  arithmetic: with control operations waiting in every maintenance slot the sweep gets half of the
  512 slots of a pass, so 16,416 expired entries are invalidated within 66 passes, against the
  8,388,608 epochs after which the 24-bit expiry compare would turn.
* The field values of the context state, the CRC, repair candidates, length checks, drops other than
  no room, bank commits, egress stalls (a frozen cycle is a stutter) and reset during traffic.
* In the rewrite run, forwarding across S28: its contexts expire four cycles after their last touch,
  so the ways and buckets runs cover it with a timeout of two epochs.
* The stash is given the key table's visibility. Stash flops written earlier are also covered,
  because the in-flight table returns the same newest word.

Decisions fixed by the model
----------------------------

These rules hold in the model and are required of the lookup and the context engine.

#. The in-flight table holds the key-table writes decided at S19 in the three previous cycles (at
   S20, S21 and S22), one per cycle, and the lookup overlays them on the RAM words and the stash
   newest first, by location. A table of two misses the write decided three cycles earlier
   (fault 1), and an oldest-first overlay returns a superseded word (fault 9).
#. The stash is overlaid exactly like the ways (fault 8).
#. A learning packet or control insert takes the first location that is invalid or expired in that
   overlay, ways in order and then stash entries in order. An entry is never moved.
#. The sweep pointer and epoch seen at S19 are those of the same cycle as the visit: with pointer
   ``P``, positions below ``P`` were visited in this epoch, and the visit of the last of them saw
   every write decided up to the previous cycle. A touch stores ``E + T``, plus one when the entry's
   position is below ``P`` (faults 10 and 11).
#. From its timing-out visit on, the entry is free to every lookup. A packet whose S19 is in the same
   cycle as that visit, or later, misses and learns, so the sweep and the lookup never disagree.
#. The timeout is counted at the timing-out visit, as in the block (`doc/interface.rst`, "Timeouts
   and the sweep"), and never by the write that removes the entry. The invalidate clears the entry
   only when valid, key and expiry still equal what the visit saw (faults 5 and 14).
#. A learning packet may take an expired entry before its invalidate arrives, and the invalidate
   then finds another word and does nothing. The entry was counted at its visit, so it is counted
   once whichever of the two writes removes it.
#. A visit that finds an entry valid at or past its expiry records it whenever the register is free,
   in every later pass (fault 6). Control operations and the sweep alternate for maintenance slots
   when both wait, and the pending invalidate is always sent eventually (fault 13).
#. A control delete acts only on a live entry. An expired entry is left to the sweep and counted as a
   timeout.
#. A control insert of a live key rewrites its word in place with a fresh expiry and resets the
   state to none. A decompression IR on a live key rewrites its word in place and sets the state from
   the IR. Both are in-flight writes like any other.
#. A readout takes the state with the same forwarding as a packet, so it sees every packet admitted
   before it. Its state is checked only for a live entry, because an expired entry's state has no
   meaning.
#. At S24 a learning packet takes the none state and ignores both the state RAM and S26 to S28
   (fault 4). At S25 it also ignores the packet ahead (fault 12), which matters only when an entry
   expires and is learned again within one cycle, as with a timeout of zero epochs.
#. At S24 forwarding takes the newest of S26, S27 and S28 (faults 2 and 7), and at S25 the verdict of
   the packet ahead (fault 3).

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests
     - Outcome in the model
   * - Learning and a control delete in adjacent slots
     - One slot holds one item, so the older acts first. An older delete frees its location for the
       learner behind it. A younger delete removes the freshly learned entry, and the learner's own
       update still completes.
   * - Learning while the stash is full and a control delete in the slot before
     - The learner takes the deleted location if it is a candidate, and otherwise passes with no room.
   * - A timeout and a packet of that context
     - The visit wins when the packet's S19 is in the visit's cycle or later. The packet learns anew
       from none and the pending invalidate finds a different word and does nothing.
   * - Two inserts to one bucket
     - The younger sees the older in flight and takes the next free way, then the stash, then no
       room. Two learners of one key make one entry, and the younger hits it.
   * - A readout and packets of that context
     - The readout returns the state left by the packets ahead of it and by none behind.
   * - An IR and compressed packets of that key behind it
     - Every younger packet reads the IR's word from the in-flight table.
   * - An invalidate and a relearned entry
     - The invalidate compares key and expiry, finds the new word and does nothing.

Counterexamples and directed tests
----------------------------------

Each fault below was put into a copy of the model. The trace length is in cycles from reset, and
each trace is the stimulus of a directed test for the lookup or context-engine testbench.

.. list-table::
   :header-rows: 1
   :widths: 4 24 8 64

   * - #
     - Fault (run)
     - Cycles
     - Directed test: stimulus and expected outcome
   * - 1
     - In-flight table two deep (ways)
     - 3
     - A new key's packet and a second packet of the same key three cycles later. Expected: the
       second hits the first's location and starts from the first's update, and one entry exists.
   * - 2
     - No forwarding from S28 (ways)
     - 8
     - One context with packets four cycles apart and nothing of it in between, both ports.
       Expected: each packet's state follows its predecessor's.
   * - 3
     - No selection at S25 (ways)
     - 5
     - Two packets of one context in adjacent slots, from either port. Expected: the second starts
       from the first's result.
   * - 4
     - Learned bit ignored at S24 (ways)
     - 3
     - Learning into a location after reset, with the state RAM filled at random. Expected: the
       first packet starts from none and leaves as IR.
   * - 5
     - Unconditional invalidate (ways)
     - 8
     - A packet of a flow in the cycle its entry's timing-out visit is made, then packets 1, 2 and 3
       cycles behind. Expected: the packet learns the entry again, the invalidate leaves the new
       entry in place, the timeout is counted once, and the packets behind hit the new entry.
   * - 6
     - No retry after a busy register (ways)
     - 12
     - Two entries whose timing-out visits fall between two maintenance slots. Expected: both are
       invalidated, the second on a later pass, each counted once.
   * - 7
     - Forwarding takes the oldest of S26 to S28 (ways)
     - 7
     - Packets of one context in cycles 0, 1 and 3. Expected: the third starts from the second's
       result, not the first's.
   * - 8
     - Stash left out of the in-flight overlay (buckets)
     - 2
     - Fill a bucket's ways, learn a key of it into the stash, and send its second packet one cycle
       behind. Expected: a hit on the stash entry, no second learn.
   * - 9
     - In-flight table oldest first (rewrite)
     - 2
     - A packet that learns a CID, an IR on that CID in the next slot, and compressed packets 1, 2
       and 3 cycles behind the IR. Expected: each uses the IR's static fields.
   * - 10
     - Touch without the extra epoch (timeout)
     - 1
     - A touch at every offset of the pointer to the entry's position, timeout 0 to 3. Expected: the
       entry is free from the visit in epoch ``E + T`` or ``E + T + 1``, never before ``T`` passes
       after the touch and always ``T + 1`` passes after it.
   * - 11
     - Visit and lookup one cycle apart (timeout)
     - 2
     - As test 10 with the packet in the visit's cycle and one cycle either side. Expected: the
       lookup sees the entry expired exactly from the visit's cycle on.
   * - 12
     - Learned bit ignored at S25 (short)
     - 5
     - Timeout of zero epochs, a packet that learns an entry just before its visit and a packet of
       another key that learns the same location one cycle behind. Expected: the second starts from
       none.
   * - 13
     - Invalidate never sent (ways)
     - 23
     - All contexts timing out in one pass with control operations waiting in every maintenance
       slot. Expected: every entry invalidated within the drain bound, every control operation done,
       both in alternating slots.
   * - 14
     - Invalidate counts without comparing the expiry (ways)
     - 8
     - As test 5, where the packet that learns again has the flow's own key, so only the expiry
       tells the two entries apart. Expected: the new entry stays and one timeout is counted.

While the model was written, an earlier form showed the lookup treating an entry as expired one
cycle before its visit, which fixed decision 4, and a form with unfolded epochs needed eight epochs
to drain three entries at one maintenance slot in two passes, which fixed the drain arithmetic
above. A first choice of one epoch of timeout in the ways run let fault 2 pass, because no context
outlived the forwarding window, so that run uses two epochs.
