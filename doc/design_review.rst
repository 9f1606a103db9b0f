Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and worked concrete
cases through it. Rows 1 to 10 are the faults of that review and rows 11 to 15 those of a second
review of the fixed plan. Later rows come from later changes of the design. Rows 18 to 22 come from
the review of the bidirectional modes and the feedback channel, made by a reviewer who had no part
in that plan. Row 23 is a fault found in the compressor's ACK rule after it was built, and rows 24
and 25 come from a review of its fix by a reviewer who had no part in it. Each row gives the failing case, its severity, the fix now in the specification and
the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 36 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Flow B learns the location that timed-out flow A held, or any location after reset. The state
       read returns A's full state or garbage and no older packet matches, so B's first packet is
       packed in a small format against A's references.
     - Data corruption
     - A packet that learned its entry starts from a fresh start state and ignores both the RAM word
       and the forwarding window.
     - ``test-lookup`` and ``test-ctx_engine`` (learned packets into used IDs start afresh),
       ``top_learn_reuse`` (a location freed by a delete), ``top_reset_ctx`` (every flow after a
       reset), ``formal ctx_engine_none`` (bounded proof, depth 13), ``formal
       ctx_engine_comp_forward`` (bounded proof against a sequential model, learned packets
       included)
   * - 2
     - The far end reuses CID c for flow B, sends an IR and a compressed packet two cycles later.
       The
       lookup hits A's word, nothing rewrites its static fields, and the compressed packet passes its
       CRC but is rebuilt with A's addresses.
     - Data corruption
     - Every decompression IR rewrites its key word as an insert, tracked in flight, and younger
       packets see the newest word. The IR's CRC is finished by S19.
     - ``test-lookup`` (IR rewrites seen by younger packets), ``top_cid_reuse``
   * - 3
     - A timeout wrote nothing, so after 65,536 epochs (1.87 s) an idle entry looks freshly touched.
       A returning flow hits stale state, a key can match in two ways and the timeout is counted
       twice.
     - Data corruption
     - The sweep sends a conditional invalidate through a maintenance slot and retries on later
       passes once the earlier invalidate of the entry has reached its decision. The timeout is
       counted at its timing-out visit, because with the queue full an invalidate can wait several
       passes, and every invalidate reaches its decision within ``INVALIDATE_DEPTH x 64 + 20``
       (276) enabled cycles of entering the queue. The lookup treats the entry as free from its
       timing-out visit on.
     - ``test-lookup`` (proof build run across the epoch wrap, each timeout counted three enabled
       cycles after its visit, and ``layout-5`` and ``layout-6`` with the invalidate queue full),
       ``test-timebase`` (queue waits on the real frame), the ``invalidate_within_limit`` and
       ``invalidate_once`` assertions of ``pmap_lookup_checker``, ``make model``,
       ``top_epoch_wrap`` (proof build at the top)
   * - 4
     - Flow A hits just before the sweep visits its entry and its expiry write lands later. Packet B
       of the same flow, two cycles behind, reads the old expiry after the visit, finds the entry
       free and learns it again over A's update.
     - Data corruption, lost packet
     - Every key-table write, the touch included, stays in the in-flight table until a read can see
       it, and both the lookup and the sweep consult it.
     - ``test-lookup`` (packets 1, 2 and 3 cycles behind a timing-out visit), ``make model``,
       ``top_timeout_race``
   * - 5
     - Per-context CRC terms of the static fields were to be stored. After a new polynomial is
       committed every stored term is stale.
     - Data corruption
     - No CRC value is stored. The static term is computed per packet with the constants of the
       packet's own bank.
     - ``top_commit_inflight`` (bank per packet), ``top_crc_commit``
   * - 6
     - With strict alternation a 65-byte frame that may grow by 64 bytes reserves three beats and
       waits four cycles for its next slot, 143.8 Mpps against 147.1 Mpps needed. At the bare byte
       rate, 192.3 Mpps x 3 beats exceeds the 575 M beats per second of one port.
     - Missed requirement
     - A port lends its unused slot to the other port and the owner always wins its own. The
       bare-rate
       miss at 65 and 66 bytes with 64-byte growth is listed as a known limit.
     - ``test-ingress``, ``top_shaping_lending``, ``top_lending_rate``, ``top_throughput`` and the
       full sweep of ``make throughput`` (pass-through), proof ``pmap_ingress`` (owner wins)
   * - 7
     - The decompressor's one-cycle update (forwarding, decode add, CRC tree, compare, pick,
       reference mux) needs 1.9 to 2.8 ns at the slow corner against 1.739 ns.
     - Timing failure
     - The update spans S24 and S25 with one step of speculation on the same-context packet ahead:
       twenty decodes at S24, twenty CRC compares selected by the predecessor's registered verdict
       at S25.
     - ``test-ctx_engine`` (each of the five predecessor outcomes, repairs on the last candidates
       followed at once by another packet), ``top_ctx_repair_last`` (a repair on the stride
       correction with the next packet of the context right behind it),
       ``top_decomp_back_to_back``, ``formal ctx_engine_forward`` (bounded proof of the
       decompressor loop to depth 14 in the narrow proof build, which does not finish and is a
       known issue) and the same
       property under random stimulus in ``test-formal-sva``. Timing of the loop in the README
   * - 8
     - The sweep covers 16,384 locations but there are 16,416 contexts, so stash entries never time
       out and a full stash stays full.
     - Missed requirement
     - Stash entry i is checked when the pointer passes i x 512, in the same pass.
     - ``test-lookup`` (stash entries time out and are learned again), ``top_stash_timeout``
   * - 9
     - A 1,175-byte compressed frame is admitted after three beats with its length unknown, so the
       IPv4 total length, UDP length and checksum cannot be inferred in time.
     - Data corruption
     - Only a frame that ends inside the header window may use a format without a length field.
     - ``top_passthrough_sizes``, ``top_window_gaps`` and ``test-realigner`` (sizes across the
       window, with gaps), ``top_ctx_loopback`` (voice frames longer than the window compressed and
       rebuilt), ``top_length_formats``
   * - 10
     - The sweep copy holds no profile, so neither the sweep nor a packet of another profile can
       apply
       the right limit, and an RTP packet could treat a live UDP entry as free.
     - Data corruption
     - The key word and sweep copy hold the expiry epoch (touch epoch plus the profile's timeout).
     - ``test-lookup`` (two profiles with different timeouts in one bucket), ``top_two_timeouts``
   * - 11
     - The timestamp offset changes (start of a talk spurt) in a packet that is lost. The next
       packet
       carries only sequence bits, the CRC covers only the sequence number and carried fields, and
       it passes while the timestamp is rebuilt with the old offset.
     - Data corruption
     - Every compressed format's CRC image includes ``TS_scaled - SN`` and ``IP_ID - SN``, carried
       or
       not, and the compressor sends a changed offset for the whole loss window.
     - ``top_offset_change``, ``top_modes_r_changes`` (the same loss in R, where the offsets are
       carried until a confirming ACK)
   * - 12
     - The compressor picks the LSB width from the previous packet alone. After a loss burst the far
       end's reference is older, the value decodes outside its interval, and a CRC-3 passes one such
       packet in eight.
     - Data corruption
     - Widths come from a conservative minimum and maximum over at least the loss window, kept as
       two
       alternating blocks of loss-window length in the context.
     - ``top_ctx_loss_bursts`` (bursts of 1 to 15 packets, every following packet rebuilt),
       ``top_lsb_widths`` (every width chosen by the rule over loss windows of 1 and 3),
       ``top_ts_jumps`` (``TS_scaled`` jumps of 2^16 and more, carried or implied),
       ``formal lsb_roundtrip`` (complete proof that every value the rule accepts decodes back
       from any reference in the conservative range), ``test-formal-sva-ts-jumps`` (the same
       properties under random timestamp jumps of multiples of 2^16), ``top_modes_loss_o`` and
       ``top_modes_loss_r`` (bursts of up to 15 packets in O and 200 in R on every profile, at
       least 99% of the following packets rebuilt)
   * - 13
     - A short frame whose IP or UDP length does not match its frame (trailing bytes, or a truncated
       packet) is sent without a length field. The far end infers the lengths from the frame and
       rebuilds a header that differs from the original.
     - Data corruption
     - A length-less format needs a frame that ends inside the header window and IP and UDP lengths
       equal to what the far end will infer. Otherwise a length-carrying format is used.
     - ``top_ctx_loopback`` (padded 64-byte frames rebuilt byte for byte), ``top_length_formats``
   * - 14
     - Software writes a table during a commit, before the copy into the shadow bank. The copy
       overwrites the write, or the write lands in a bank that packets still read.
     - Data corruption
     - The shadow bank is closed to writes from the commit until the copy has finished
       (``STATUS.shadow_locked``, SLVERR).
     - ``test-ctrl``, ``top_commit_inflight``, ``top_commit_write_lock``
   * - 15
     - An entry at location 16,000 is touched in epoch 10 while the pointer is at 100, with a
       timeout of 5 epochs. The visit in epoch 15 does not find it past its expiry, and the next
       visit, in epoch 16, comes 114,204 cycles after the touch, 32,284 cycles later than one sweep
       beyond the limit allows. Expiring on equality alone would instead time out an entry at
       location 100 touched at pointer 16,000 almost a sweep early.
     - Missed requirement
     - A touch stores the current epoch plus the timeout, plus one when the pointer has already
       passed the entry's position in this pass. The entry expires at the visit whose epoch equals
       the stored value and is retried while still valid, so a timeout falls between T and T + 1
       sweeps after the last touch.
     - ``test-lookup`` (timeout race and two timeouts in one bucket), ``make model`` (timeout
       model), ``top_timeout_bounds``
   * - 16
     - A compressed packet's CRC base term is requested from the CRC lane at S21, before the context
       state arrives at S23. An IR-DYN one slot ahead changes the TOS, or the UDP checksum
       flag, and the base term still covers the old value and shifts the image by the checksum
       bytes. The packet fails its CRC, or a CRC-3 passes it with a wrong header.
     - Data corruption
     - The UDP checksum (zero when absent) and the dynamic fields sit at fixed places at the end of
       every CRC image. The base term covers the rest, and the engine adds the columns of the
       context's dynamic fields and checksum, resolved at S23 like the flag, before the S25
       compares.
     - ``test-ctx_engine`` (IR-DYN and flag changes ahead of compressed packets),
       ``test-decompress_image``, ``top_ctx_loopback``
   * - 17
     - A compressed packet without a length field, at its class's maximum packet length, hits a
       context that carries the UDP checksum. The lookup checks the length at S19 without the two
       checksum bytes, because the flag is held in the context state read at S21, and drops the
       packet with ``REASON_DROP_LENGTH``. The state cannot be waited for, because the touch is
       decided at S19 and an IR-DYN one to three slots ahead could change the flag with a CRC verdict
       that comes at its own S23.
     - Missed requirement
     - The UDP checksum present flag is a static field of the decompression key word, written only
       by an IR or a control insert. The lookup checks the length with and without the checksum
       bytes at S17, and the newest key word picks one. An IR-DYN with another flag is dropped, and
       a compressor that sees the flag change sends IRs.
     - ``test-lookup`` (length check by the key word's flag), ``test-decompress`` (both payload
       lengths), ``test-ctx_engine`` (IR-DYN flag mismatch, IRs after a flag change),
       ``test-top-decomp-length`` (packets one below, at and over the limit, with and without the
       checksum), ``test-top-decomp-order`` (packets also cut inside the checksum bytes)
   * - 18
     - R, ``L`` = 4. ``DTS`` changes at ``SN`` 500 and packets 500 to 510 are lost, but the change
       was repeated only ``L`` times. Packet 511 leaves with an implied timestamp that the
       decompressor, holding 499 and the old ``DTS``, decodes 19 strides off, and a CRC-3 passes one
       such packet in eight.
     - Data corruption
     - In R an offset change is carried until a confirming ACK, like a dynamic change, and moves the
       pending ``SN``.
     - ``top_modes_r_changes`` (every timestamp offset, IP ID offset and TOS change of the voice,
       UDP and IP-only flows inside a burst of ``L`` + 5 to ``L`` + 14 packets, every rebuilt header
       equal to the original)
   * - 19
     - O, ``L`` = 4, no refresh. The NACK after a burst is dropped at the full output FIFO, no other
       NACK follows, and the compressor stays full. Or the NACK arrives and a second burst covers
       all four repair IR-DYNs.
     - Lost packets without limit
     - NACKs repeat at the first failure and each time the failure count reaches a power of two,
       then every 16 failures. In O a NACK always restarts static-only with a fresh update repeat of
       ``L``.
     - ``top_modes_o_nack`` (the first NACK of every failure lost on the channel),
       ``top_modes_o_repair`` (the same, and the ``L`` repair IR-DYNs after every burst lost), each
       flow rebuilt again within 24 of its packets
   * - 20
     - The far end still holds the static fields of the previous occupant of CID c. The new flow's
       IRs are all lost, and in R its compressor, moved to static-only by a NACK, sends IR-DYNs that
       all fail against the old static fields and draw no element.
     - Livelock
     - An IR-DYN that fails its CRC on a context draws a rate-limited STATIC-NACK, and an R context
       falls from static-only to none after ``2L`` packets without a confirming ACK.
     - ``top_modes_r_reuse`` (flow B learns the location of flow A, whose static fields the far end
       holds, and loses every IR among its first ``3L`` packets; no wrong header, B rebuilt and
       compressed from then on)
   * - 21
     - A CID is deleted and learned again at once, or the block resets. A round trip of ACKs about
       the old occupant, whose ``SN`` values are small like the new flow's master ``SN``, confirms
       the new flow while its IRs were lost, and its headers are rebuilt with the old flow's
       addresses.
     - Data corruption
     - A 4-bit incarnation tag, advanced from the location's previous one at every learn and insert
       and kept in the state word, is carried in IR and IR-DYN inside the CRC image, stored by the
       decompressor and echoed in every element. An element with another tag is ignored and counted
       in ``GCNT_FB_IGNORE_STALE``.
     - Top-level tests of stale feedback after a delete, a timeout and a reset of this block, with
       ACK ``SN`` values that would confirm the new flow, no header rebuilt wrongly and the stale
       elements counted: ``top_modes_stale``
   * - 22
     - With the feedback path cut, the current R block passes ``2^15`` values, the serial compare
       folds it to one value, narrow formats fit again, and after a burst the decompressor decodes
       outside its interval. The same happens when a round trip holds ``2^15`` packets of one flow.
     - Data corruption
     - After 16,384 packets without a confirming ACK an R context sends only IR-DYN, restarts its
       blocks and moves its pending ``SN`` forward. The specification states the round-trip limit
       of fewer than 16,384 packets of one flow.
     - ``top_modes_r_cut`` (the channel cut for 16,984 packets of one flow, then a burst of 150, no
       header rebuilt wrongly, no compressed format past the limit, 99% rebuilt after the burst)
   * - 23
     - O, ``L`` = 3, packets reordered upstream. Packet Y (``SN`` a) reaches the far end and its ACK
       is delayed. Seven packets from a - 100 on rotate Y out of the range, whose high falls to
       a - 94. A TOS change at a - 93 sets the pending ``SN`` to a - 93, and its first two IR-DYNs
       (a - 93 and a + 1) are lost. The ACK for Y lies between pending and the range high, confirms
       the change and ends its repeats, and the far end never learns the new TOS.
     - Data corruption
     - The highest ``SN`` sent is a state field of its own (word 11), which no block rotation or R
       limit lowers. Every pending ``SN`` and the confirm window take it in place of the range high.
     - ``top_modes_ack_range_o`` (the case above, every rebuilt header equal to its original),
       ``test-ctx_engine`` (the late ACK after a backward step is stale), ``formal
       ctx_engine_comp_forward``
   * - 24
     - O, ``L`` = 3, full. An IR refresh at ``SN`` 29,668 has its ACK delayed. The ``SN`` then steps
       by 21,846 twice, so the highest ``SN`` sent wraps to 7,824, and a TOS change at 29,667 lies
       above it. Its first two IR-DYNs are lost and the late ACK for 29,668 confirms the change. A
       flow that moves by one per packet does the same with an ACK 65,536 packets late.
     - Data corruption
     - An ACK carries only its ``SN`` and tag, so the specification bounds the age of feedback in O
       and R: it must be applied before the highest ``SN`` sent has moved ``2^15`` or more past the
       acknowledged packet, as the round trip of R is already bounded. No change to the design.
     - Stated limit (Compressor feedback), not tested
   * - 25
     - The specification read a forward step of exactly ``2^15`` as a backward step in its prose,
       while its formula moves the highest ``SN`` sent on it, so two implementations differ in the
       stale count and the state word.
     - Ambiguity
     - The prose follows the formula: a forward step of more than ``2^15`` reads as a backward step.
     - None. The RTL, the transaction model and the formal reference follow the formula, and no test
       takes a step of exactly ``2^15``

Of the runs named in rows 18 to 22, all pass except ``top_modes_o_nack`` and
``top_modes_o_repair`` of row 19. In both, a later loss of ``L`` or more packets hides a change
and a CRC-3 format passes against the old context, which the README lists among its known issues,
so the recovery of row 19 is built but not shown by a passing run.
