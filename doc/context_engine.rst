Context engine
==============

The context engine (``pmap_ctx_engine``) holds the compressor and decompressor state of every
context and updates it once per packet, in admission order, at a rate of one packet or maintenance
operation per enabled cycle. It spans stages S20 to S28. The state word of a table location is read
from a 1R1W memory (``pmap_ram_1r1w``, ``TABLE_LOCATIONS`` x 384) at S21, with the data at S23, and
written at S25. The states of the stash entries are flops read and written with the same timing, so
one forwarding window serves both. Every stage register is enabled by ``pipe_en``, and the memory
and stash are written only in enabled cycles.

The read at S21 cannot see the writes of the four operations ahead. At S24 an operation therefore
takes the newest final state among the older operations at S26 to S28 with its context ID, or the
memory word when none matches. The one operation that is not final yet is the one at S25. Its
outcome is resolved by one step of speculation: an operation at S24 computes its update for every
state the operation ahead can leave, and at S25 it selects the one named by that operation's
outcome, which is registered at S26 by then. No recurrence is longer than one cycle.

Stages
------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S20
     - Operation kind decoded from the lookup's S20 registers: compression packet, decompression IR, IR-DYN or
       compressed packet, insert, readout. A format or IR-DYN that does not suit the context's kind
       and IP version is marked for a drop.
   * - S21
     - State memory read and stash read at the context ID.
   * - S22
     - Profile and format table of the packet's bank for the compressor (widths and interval
       offsets, refresh limits, loss window).
   * - S23
     - Memory data. ID compares against the operations at S24 to S27. The dynamic fields of a
       decompression context and the last twelve bytes of its image. CRC column request. Decode
       constants of the packet. Compressor constants, and the gaps of the memory word. Drops
       decided before the loop.
   * - S24
     - Forwarding select. The context term of the CRC, twenty-seven decodes, the choice of the
       row the operation ahead takes and the decompressor's failure limit, or the window tests
       and updates of every compressor row the operation ahead can leave, and the row selects.
   * - S25
     - Selection by the registered outcome of the operation ahead, the decompressor's twenty CRC
       compares and verdict, the compressor's packet type, format and growth decision. State write,
       results, readout.
   * - S26 to S28
     - Final states of the three operations ahead, forwarded to S24.

Operations
----------

A packet that takes state (``read``) is a compression packet that did not learn its entry, an
IR-DYN, a compressed packet or a readout without error. An operation that leaves state (``write``)
is any packet with a context and an insert. A decompression IR writes without reading. Deletes and
invalidates pass through without touching the state.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operation
     - State
   * - Compression packet
     - Learned: starts from the start state and ignores the memory word and forwarding. Otherwise
       the sequential rules of the specification on the resolved state.
   * - Decompression IR
     - Full state, every reference and offset from the IR, the previous ones equal to them, failure
       count zero.
   * - IR-DYN
     - A pass writes the state as an IR does. A failure counts as a failure of the context.
   * - Compressed packet
     - Four candidates on a full context. A none or static-only context drops it with
       ``REASON_DROP_CTX_STATE`` and leaves the state unchanged.
   * - Insert
     - Writes all zeros, the none state with no update to repeat.
   * - Readout
     - Returns the key word and the resolved state on ``ctx_ctrl_readout_*`` at S25. A readout with
       an error returns zeros with ``ctx_ctrl_readout_error`` set.

A format drop needs no state and is decided before the loop, leaving no write. A compressed header
whose UDP checksum runs past a known frame end, given the key word's checksum flag, is dropped with
``REASON_DROP_FORMAT``. In the block the lookup has already dropped such a packet at S19 from the
same key word, so the engine sees it only in its own testbench. Otherwise a format or IR-DYN that
does not suit the context is dropped with ``REASON_DROP_CTX_STATE``. A compressed format does not
suit a context when it carries the timestamp or marker and the context is not UDP-RTP, or carries
the IP ID and the context is IPv6. An IR-DYN does not suit it when its kind, IP version or UDP
checksum flag differs from the key word's. Such a packet is marked refused at S23 and keeps its
operation, because in O and R it counts as a failure of its context. The loop gives it the keep
verdict, and it writes its found state in U and the failed control in O and R.

Forwarding and speculation
--------------------------

At S23 the operation compares its context ID with those of the writers at S24 to S27. The match
with S24 becomes ``pred_same`` at S24. The newest of the others selects, at S24, one of the final
states at S26 to S28, else the memory word registered at S24. At S25 the state the operation was
given is exactly ``pred_same ? final(S26) : base``, which a readout returns and the bound checker
compares with a sequential shadow of every write.

An operation at S24 with ``pred_same`` takes its candidate states from the S25 registers of the
operation ahead, which hold a row for every outcome of that operation's own predecessor. An insert
ahead leaves zeros. Each loop below keeps the rows it needs and selects one at S25.

The result equals sequential processing for packets of one context on consecutive cycles, from
either port, because admission gives every operation one slot in order and its S25 input is then
the state the sequential model holds. Every older writer is at S25, at S26 to S28, or was written
to the memory before the read at S21. The S24 work on a row depends only on that row and the
packet's own fields, and every state the packet ahead can leave has a row. Selecting at S25 the
row its registered outcome names is therefore the same as running the update after it.

Decompressor loop
~~~~~~~~~~~~~~~~~

The operation ahead can leave five states: a pass on one of its four candidates, or its references
unchanged. The unchanged row has two control variants, failed (failure count plus one, static-only
at the limit) and untouched, chosen at S25 by whether the verdict ahead was a failure.

The packet ahead holds five rows and their candidates in its S25 registers, one for each row it
may take, because the outcome that names its row is registered only at S26. At S24 the packet
behind forms the five exit rows of each of them, twenty-five in all. In a pass row the previous
references take the row's, the references take the candidate's, and a changed offset moves its old
value into ``DTS_prev`` or ``DID_prev``. The packet decodes its four candidates against every exit
row with ``pmap_decompress_decode``, and also against the forwarded word and the fields an IR or
IR-DYN ahead sent, twenty-seven decodes in all, and compares each candidate's offsets with its row
to form the changed-offset bits.

Only then does the packet choose its five rows and twenty candidates. The choice is one-hot and was
registered at the end of the previous cycle from the outcome of the packet two ahead, together with
``pred_same`` and the kind of the packet ahead: one of its five rows, the forwarded word, the sent
fields (pass rows only, for an IR or IR-DYN ahead), or nothing, which leaves the zeros of an insert.
It is an AND-OR in front of the S25 registers, so no add, compare or CRC term follows an outcome of
the loop.

At S25 the packet forms twenty CRC values, each the S25 base term XOR the columns of the candidate's
SN, DTS, DID and, when the format carries it, TS_scaled, and compares them with the received CRC at
the format's width. Its row is ``verdict_row(verdict ahead)`` when the packet ahead is the same
context, else the unchanged row, and this choice is registered one-hot as the verdict ahead is
formed. On a full context the first candidate that passes in that row wins, otherwise the verdict
is a failure. A failure leaves the references and counts. An IR passes, and an IR-DYN passes when
its base term equals its CRC. The control after a failure is formed for each of the three control
variants from registers and then chosen, so the failure count is never added after the choice.

Two arrangements keep the arithmetic ahead of the outcome choices. The one taken decodes against
every state the packet ahead can leave under every outcome of the packet before it, and applies the
older outcome as a plain choice at S24, so only twenty candidates reach the S25 registers and the
CRC compares. Choosing at S25 with both outcomes would need a hundred candidates and a hundred CRC
compares. Splitting each decode into a part without the row and a row part that is only selected
does not fit the interval decode, whose single add joins the reference with a constant of the
packet, so the add would still follow the choice. The cost of the arrangement taken is seven decodes
for every five before.

Every choice register is copied, each copy driving at most 48 select inputs, and the copies are
written in separate blocks marked ``(* keep *)`` so that synthesis does not merge them. The decode
constants are registered once per group of decodes, and the forwarding select of the state word
once per 48 bits, for the same reason.

Decompressor feedback
~~~~~~~~~~~~~~~~~~~~~

The control part of the decompressor state (state, failure count, the compressor's mode and tag
last seen, ACK count) has three variants at S25, as before: after a pass ahead, after a failure
ahead, and untouched. The pass variant is no longer a constant. It is the control that the packet
ahead leaves on a pass, which that packet forms at its own S25 from its found control without its
verdict and which is registered beside the other two. A keep verdict ahead selects the failed
variant when the profile's mode is O or R, because such a drop counts as a failure there.

For each variant ``decomp_next`` forms, from registers only, the failed control, whether the new
failure count sends a NACK (1, 2, 4, 8 or a multiple of 16), the control after a pass with its ACK
count, and whether the pass sends an ACK. The select registered from the verdict ahead picks one
set, and the packet's own verdict then picks the final control and the element's kind, tag and
``SN``. No compare or add follows either select. The profile's mode, the ACK interval (0 taken as
1) and the failure limit are read at S24 from the packet's bank and profile and registered.

A packet that the lookup dropped with ``REASON_DROP_NO_CTX`` has no operation in the engine. Its
control, its type and CID from the unpacked fields, and the classifier's profile (read at S24) are
enough at S25 for the STATIC-NACK with tag zero. The element, with the CID of the packet's fields
and the carrier of its ``tuser``, is registered at S26 and offered as
``ctx_feedback_valid = pipe_en && element_valid_s26``.

CRC terms
~~~~~~~~~

The CRC of a candidate's image is the XOR of three terms, because the image length does not depend
on the candidate or the context and the CRC is affine in the image bits.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Term
     - Formed
     - Content
   * - Base
     - S20 to S23
     - ``crc_decompress_base_result_s23``, requested by the image builder before the state is
       read. For a compressed packet it is the CRC of the image with SN, DTS, DID, a carried
       TS_scaled, the UDP checksum and the whole dynamic tail set to zero, the static fields taken
       from the key word and the marker and a carried IP length from the packet. For an IR-DYN it
       is the CRC of its whole image from its own fields, so the IR-DYN passes when its base term
       equals its CRC.
   * - Context
     - S24
     - The columns of the context's dynamic tail and, when its UDP checksum flag is set, of the
       packet's carried UDP checksum (``udp_checksum`` of the fields). It is XORed into the base
       term as the base enters its S25 register.
   * - Candidate
     - S25
     - The columns of the candidate's SN, DTS, DID and a carried TS_scaled.

The last twelve bytes of every image lie at fixed distances from its end, and the column helper
returns their columns with every result. Residue, stride and payload type count only when the key
word's kind is UDP-RTP, and the checksum only when the kind is UDP or UDP-RTP, because the image holds
zeros there otherwise.

.. list-table:: Distances from the image end (of a field's low byte)
   :header-rows: 1
   :widths: 30 35 35

   * - Field
     - Format carries TS_scaled
     - Format without TS_scaled
   * - Flags byte (DF bit 0, UDP checksum present bit 1, RTP padding bit 2)
     - 0
     - 0
   * - TTL, TOS, payload type
     - 1, 2, 3
     - 1, 2, 3
   * - Timestamp stride
     - 4
     - 4
   * - Timestamp residue
     - 6
     - 6
   * - UDP checksum
     - 10
     - 10
   * - TS_scaled bits 15:0
     - ``t``
     - not in the image
   * - TS_scaled bits 31:16
     - ``t + 2``
     - not in the image
   * - DID
     - ``t + 4``
     - ``t``
   * - DTS
     - ``t + 6``
     - ``t + 2``
   * - SN
     - ``t + 8``
     - ``t + 4``

Here ``t`` is 12, or 14 when the format carries the IP length. The helper reaches 24 bytes, so SN's
high byte at distance 23 is the farthest it is asked for.

The dynamic fields (DF, RTP padding, UDP checksum present, payload type, residue, stride, TOS and
TTL) are resolved at S23 without speculation, because only an IR, an IR-DYN that passes or an
insert changes them, and each of them knows its effect by its own S23. The newest such writer at
S24 to S27 gives them, else the memory word does. On a full context the state's checksum flag equals
the key word's, because an IR writes both and an IR-DYN with another flag is dropped, so the image
of a compressed packet may take either.

Compressor loop
~~~~~~~~~~~~~~~

The operation ahead either applied its update or left the state as it found it, a packet passed
with ``REASON_PASS_GROWTH``. A packet at S24 therefore keeps three rows: applied (A), unchanged (U)
and its own start state (S). Without a same-context packet ahead, U is the forwarded state.

The fields a packet's type decides (state, update repeat, offset repeat, last refresh time) are
left out of the rows. They come at S25 from the registered final fields of the packet ahead (row
A), from its found state (row U) or from the start state (row S). Everything else is formed at S24
for each row, at most one add deep: the master sequence number, DID, the block count, the window
join, the refresh count and its due test (zero, or at least ``N``), the window fits of every
format, and the dynamic and offset change tests.
The time test is formed twice, against the found refresh time and against the time of the packet
ahead, and S25 picks the second when that packet was an IR.

The packet ahead has not chosen its row when this work starts, so the work is done on every state it
can leave and the result is picked afterwards. There are six candidates: the next state of each of
the three rows of the packet ahead, its found row A, its other found state (row U, its start state
when it learned its entry, or zeros after an insert) and the forwarded state. The packet's own start
state is a seventh, without fits. Row A is picked from the first three candidates, or the zeros
after an insert, by the effective row of the packet ahead. Row U is picked from its found row A and
its other found state by its found row, or is the forwarded candidate when the packet ahead is
another context. Both that choice and the forwarded state itself are picked by the compressor's own
copies of the engine's same-context bit and forwarding select, registered from S23. The typed fields
of the found row A, the other found state and the forwarded state get their time and restart tests
at S24 in the same way.

At S25 the row is S for a learned packet, A when the same-context packet ahead applied its update or
was an insert, else U, and S again when that row is the none state with no update to repeat. These
found and effective rows are decided at the end of S24, from the applied bit and type fields that
the packet ahead forms at S25 and from the restart test of row U, and are registered one-hot. The
sequential steps then run on selects and 5-bit counters only: a dynamic change reloads the update
repeat and turns full into static-only, an offset change reloads the offset repeat, and the refresh
test, the packet type, the first fitting format, the growth bit of the chosen type and the update of
the type's fields follow. The first fitting format and its growth bit are formed twice from the
registered fits, once over all fits and once over the fits that carry the offsets, and the offset
repeat then picks one. A passed packet writes the row as it was found, a learned one its start
state.

A change of the UDP checksum flag moves any state to none, so IRs follow, because the far end
takes that flag from an IR only.

For IP-only and UDP the sequence number is the master one, ``SN = last SN + 1``. The start state
holds last SN 0xFFFF, so the packet that starts a context gets SN 0 from the same rule.

Elements, inserts and tags
~~~~~~~~~~~~~~~~~~~~~~~~~~

A feedback element and a control insert run through the compressor loop like a packet. Both read
the state, are forwarded and forwarded to, and always write what they decide, so the operation
behind one of them takes its row A. Neither ever restarts. An insert of a compression key reads
the location for its tag alone and writes zeros with the next tag. An insert of a decompression key
writes zeros and reads nothing.

The mode, tag, pending SN, unacknowledged count and highest SN sent (word 11) are body fields, so
every decision on them is made at S24 for each candidate row. For an element each row forms the tag
match, the mode asked, the two serial differences of the confirm test against that row's pending SN
and highest SN sent, the three of the rotation test against both ends of the current block and the
high end of the previous one, and the next body (mode, pending SN, count and, for a rotating ACK in
R, the previous block taken from the current one). Each row also carries the span of the current
block for a rotation. For a packet each row forms the R block rule, the count step, the block close
at a count of ``L`` or more, the limit test, the ``2L`` test and the test of its SN against the
highest SN sent. The block close compares the count with ``L`` and the count step with ``L``, so
that no 5-bit sum can wrap. The SN test is one add, the packet's SN plus the complement of the
highest SN sent, and for the master sequence number the last SN minus the highest SN sent, because
the packet's SN is the last SN plus one. Its sign moves the highest SN sent to the packet's SN and
selects the pending SN of a change (the packet's SN or the highest SN sent plus one) and of the R
limit (the packet's SN plus one or the highest SN sent plus one), each formed beside it, so none of
them is deeper than the confirm test.
The limit test takes the full state of the row before the packet ahead, which is exact because
whatever changes the state of an R context also restarts its count. At S25 the element's kinds and
the R rules only select the typed fields, as the packet steps do.

A learned packet reads its location for the tag of what it held. Its start row takes the next tag
of row A or row U, or tag 1 when the operation ahead is a decompressor write, chosen at the end of
S24 by the same applied bit that chooses the rows. The tag after each row is formed in that row
beforehand, so the choice is a 4-bit select.

The stale and mode-change flags of an element leave as one registered pulse on
``ctx_ctrl_fb_count`` in the cycle after it leaves S25 in an enabled cycle.

Window fit
~~~~~~~~~~

The specification's fit of width ``k`` and offset ``p`` for value ``v`` and conservative range
``[low, high]`` is ``a <= b <= 2^k - 1`` with ``a = v - high + p`` and ``b = v - low + p``, modulo
``2^W`` where ``W`` is 16 for SN and 32 for TS_scaled. With ``span = high - low``, ``b - a`` is
``span`` modulo ``2^W``, so for ``k`` below ``W`` the fit is ``a``, ``b`` and ``span`` all below
``2^k``, three zero tests on high bits. The whole width always fits, and a TS_scaled width from 17
to 31 never does, because no valid format has one.

A UDP-RTP format without the timestamp is given width 16 and offset 32,768 for ``TS_scaled`` at
S23, because the far end rebuilds the timestamp from ``(SN + DTS) mod 2^16`` with that offset
against its 32-bit reference. Its timestamp fit is then the same zero test at ``k = 16`` over 32
bits, which refuses a jump by a multiple of 2^16 even though it leaves the low 16 bits and ``DTS``
in place. A changed ``DTS`` needs no test of its own here, because an offset change reloads the
offset repeat, and a format without the timestamp is never chosen while that repeat is not zero.

The windows of ``TS_scaled`` hold the whole 32-bit value, and the serial compares of its joins and
range are 32-bit ones. Its four window ends fill words 4 to 7 of the 384-bit state word. The track
and fit logic is the same for both fields, with the value, gap and track types as parameters of
``pmap_ctx_engine_track``.

To keep the tests one add deep every row carries, for each field, the gaps ``anchor - end`` of the
four window ends, of the range's two ends, and the span. The anchor is the last SN for a master
sequence and zero otherwise, so ``b = (step + p) + gap_low`` where ``step + p`` is a per-format
constant of the packet (``1 + p`` for a master sequence, ``v + p`` otherwise) formed at S23. The
join forms every difference of the value and the window ends from the gaps in parallel and selects
the new ends, gaps and span by the serial compares. The gaps of a memory word are formed at S23 from
its window values.

Serial order is ``b`` above ``a`` when ``(b - a) mod 2^W < 2^(W-1)``. The range's low end is the
previous block's low end unless the current block's low end is not above it, and the high end is the
previous block's high end unless the current block's high end is above it. A joining value becomes
the current low end unless it is above that end, and the current high end when it is above that
end. These tie-breaks matter only when two values lie exactly half the number space apart.

Interface records
-----------------

The records are defined in ``pmap_compress_pkg``. The engine reads the fields below.

.. list-table:: ``ctx_comp_prep_t``, valid at S23
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Use
   * - ``valid``
     - A compression packet without it takes no state.
   * - ``kind``, ``ipv6``
     - Master sequence or RTP sequence numbers, and the offsets that apply.
   * - ``sn``, ``ts_scaled``, ``dts``, ``residue``
     - UDP-RTP only. Other kinds ignore them.
   * - ``did``, ``ip_id``
     - ``did`` for UDP-RTP over IPv4. ``ip_id`` for IPv4, from which the master DID is formed.
   * - ``dynamic``
     - TOS, TTL, DF, UDP checksum present, RTP padding and payload type.
   * - ``format_eligible``
     - Per format: valid, allowed by the mask, suits the kind, widths not below the minimums,
       carries the marker when it is set and the length unless it can be inferred.
   * - ``format_offsets``
     - Per format: carries the timestamp (UDP-RTP) and IP ID (IPv4).
   * - ``growth_ir``, ``growth_ir_dyn``, ``growth_format``
     - Set when that choice would grow the frame past its reservation.

.. list-table:: ``ctx_comp_result_t``, at S25
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Value
   * - ``valid``
     - A compression packet with a context.
   * - ``state``
     - The state the type was chosen from, after a dynamic change.
   * - ``packet_type``, ``format``
     - An IR or IR-DYN names the profile's format, a compressed packet its format index.
   * - ``sn``, ``did``
     - The packet's SN and DID (the master ones for IP-only and UDP).
   * - ``mode``, ``incarnation``
     - The context's mode and tag after the packet.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``, ``pipe_en``
     - in
     - Clock, synchronized reset, global enable.
   * - ``rst_n_sample``
     - in
     - The synchronized reset as sampled on every edge by ``pmap_reset_sync`` (`Reset`_).
   * - ``ctrl_profile_table``, ``ctrl_format_table``
     - in
     - Both banks, read with the packet's bank.
   * - ``decomp_ctx_fields_s15``
     - in
     - Unpacked compressed header, carried to S25.
   * - ``lookup_ctx_ctrl_s20``, ``lookup_ctx_phv_s20``, ``lookup_ctx_result_s20``
     - in
     - Packet control, header vector and lookup result (context, learned, key word), registered in
       the lookup. The engine has no register of its own at S20.
   * - ``lookup_ctx_maint_s20``
     - in
     - Maintenance record, whose low 64 key bits hold a feedback element.
   * - ``compress_ctx_prep_s23``
     - in
     - Compressor preparation.
   * - ``crc_decompress_base_result_s23``
     - in
     - Base term of the decompressor image (`CRC terms`_).
   * - ``ctx_crc_columns_request_s23``, ``crc_ctx_columns_result_s24``
     - out, in
     - Column helper request and its registered result.
   * - ``ctx_compress_ctrl_s25``, ``ctx_compress_phv_s25``, ``ctx_compress_result_s25``
     - out
     - To the packing.
   * - ``ctx_decomp_ctrl_s25``, ``ctx_decomp_phv_s25``, ``ctx_decomp_result_s25``,
       ``ctx_decomp_fields_s25``, ``ctx_decomp_key_s25``
     - out
     - To the rebuild. The control carries the verdict as ``crc_outcome``, ``format`` and the drop.
   * - ``ctx_ctrl_readout_valid``, ``_key``, ``_state``, ``_error``
     - out
     - Readout, one enabled cycle.
   * - ``ctx_ctrl_fb_count``
     - out
     - ``GCNT_FB_IGNORE_STALE`` and ``GCNT_MODE_CHANGES`` pulses.

The ``_s25`` results are formed late in S25, after the verdict, and must be registered before any
arithmetic.

Timing
------

The loop stages are built for one add per stage. Each recurrence closes in one cycle, from a
register that holds an outcome back to the registers of the next operation. For the compressor
that is from its row-select registers at S25 back to the same registers.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Recurrence
     - Path
   * - Decompressor verdict
     - Choice register, four pass bits of the chosen row, priority, verdict, the next choice
       registers.
   * - Decompressor data
     - Choice register, AND-OR of seven options, S25 registers. The decode (a 32-bit carry-select
       add and a select) and the changed-offset compare run ahead of it from the S25 registers of
       the packet ahead.
   * - Compressor outcome
     - Row selects at S25, pick of the typed fields, dynamic and offset reloads, 5-bit repeat
       logic, choice of one of the two first fits and growth bits, growth select, restart test,
       row selects of the packet behind. The two 16-way first-fit priorities run beside it from
       the picked fits.
   * - Compressor data
     - Candidate rows of the packet ahead at S25, one 16-bit add per gap, fit or join select, pick
       by a row select, S25 registers.

Register copies
~~~~~~~~~~~~~~~

A register that would drive more than a few dozen inputs is held in several copies, each loaded
from the same sources one stage earlier and driving one group of consumers. The copies are written
in separate blocks marked ``(* keep *)``, because synthesis would otherwise merge them back into one
register. Most hold the complement of the value, so that a register elsewhere holding the value
itself (the slot register of the same stage, for example) cannot be merged into a copy and hand it
all its own loads. Every copy changes on the same enabled edge as the register it stands for, so the
engine behaves exactly as with one register.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Register
     - Copies
     - Consumers
   * - State memory read enable and location (S21), write enable and location (S25)
     - One per 512 locations (24 macros of the full build)
     - Address, enable and bank decode of those macros, through the ``COPIES`` ports of
       ``pmap_ram_1r1w``
   * - Stash entry selects for the read (S21) and the write (S25), decoded one-hot
     - One per 48 bits of the state word
     - Stash read AND-OR and write enables of those bits
   * - Readout selects (S25): the read bit, and the read bit with ``pred_same``
     - One per 64 bits of the key and of the state
     - ``ctx_ctrl_readout_key`` and ``ctx_ctrl_readout_state``
   * - Profile and format table selects (S22), decoded one-hot over bank and profile
     - One per 64 profile bits, and one bank select per two format entries
     - Profile and format table reads of ``pmap_ctx_engine_comp_prep``
   * - Operation and learned bit (S24), operation (S25), bank and profile (S24)
     - One for each loop
     - ``pmap_ctx_engine_comp`` and ``pmap_ctx_engine_decomp``
   * - Forwarding select (S24) and final-state select (S25)
     - One per 48 bits of the word
     - Forwarded word and final state
   * - Final-state select of the write data (S25)
     - One per 1,024 locations (8 banks) of the memory, and one for the stash
     - Write data of those banks, and of the stash entries
   * - Decompressor choice and select registers (S24, S25)
     - One per 48 select inputs
     - Row, candidate and control choices
   * - Compressor row selects (S25)
     - One per 32 bits picked (``pmap_ctx_engine_comp_pick``)
     - Row and candidate picks

The state memory and the stash are in ``pmap_ctx_engine_store``, which holds their access copies.
It forms the write data from the two loops' final states with its own selects, instead of taking
the engine's final state, so that the final state of the compressor and decompressor drives only
the forwarding register at S26 and a few select gates, and not the data pins of every macro and
stash entry. The write stays at S25, four stages after the read.

Synthesis of the full build before placement, at the slow corner on data pins only, with 30% of
the period as input and output delay on the ports, gives the figures below. The run with the
decompressor as a black box cannot be reported by the flow, so its netlist was timed with OpenSTA
and ``syn/constraint.sdc`` directly. No placed run of the engine has been made.

.. list-table::
   :header-rows: 1
   :widths: 40 45 15

   * - Run
     - Worst path
     - ns
   * - ``make synth-unit UNIT=pmap_ctx_engine_store``
     - Read address copy through its 16 macros and its own hold multiplexer
     - 0.762
   * - ``make synth-unit UNIT=pmap_ctx_engine_comp``
     - Other-state select copy (``u_other_pick``) through a candidate's row work and fit to the
       S25 registers (132,801 cells)
     - 1.238
   * - Same
     - Packet record port (input delay 0.522) through a candidate's row work to the S25 registers
     - 1.651
   * - Engine with ``pmap_ctx_engine_decomp`` as a black box
     - Row-select copy through the outcome and the final-state select to ``final_stage``
     - 1.065
   * - Same
     - Row-select copy through the outcome to the write data of 8 macros
     - 1.264

Before placement, with Yosys and ABC mapping to the ASAP7 cells at the slow corner with
buffering and sizing, and OpenSTA on data pins with ``syn/constraint.sdc``, the decompressor's
recurrences close in 0.91 ns (choice register to the next choice registers) and 0.42 ns (choice
register to the S25 registers). The longest decompressor path is 1.59 ns, from the S25 registers of
the packet ahead through a decode to the S25 registers.

The context term at S24 is an XOR tree of 96 registered bits and their registered columns. The CRC
compares at S25 are an XOR tree of at most 80 field bits and the base term per CRC bit, then a 32-bit
compare, in parallel for all twenty candidates. ``pmap_decompress_prepare`` runs at
S23 on packet data only.

Reset
-----

The state memory and the stash keep their contents through reset, and a reset never changes a
state word. The pipeline registers are cleared by ``rst_n``, asynchronously, and each clear pin is
reached at its own time inside the skew of the reset tree. A flop cleared in that way near an edge
could hand the memory a write enable that is still on with an address or word already cleared, so
no flop that reaches a write pin of the memory or the stash through logic has an asynchronous
reset. These are the write copies and data selects of the store, the operation copies, row and
choice selects, refused bits and S26 feedback registers of the two loops, and ``pipe_en``.

``pmap_reset_sync`` samples the root of the reset tree on every rising edge with a flop that has no
reset of its own, and its output ``rst_n_sample`` is passed to the engine. Every write enable of the
memory and the stash is gated by it. The write copies and the loop registers on the write path are
cleared synchronously while it is low, and ``pipe_en`` is cleared synchronously by ``rst_n``.

Consider ``rst_n`` asserted between edges E-1 and E. The write at E is formed from registers loaded
at E-1 and from ``rst_n_sample`` as sampled at E-1, none of which a clear can change, so it
completes whole. During that cycle the S24 registers are cleared, and the write copies can load a
mixed write at E. ``rst_n_sample`` is low from E on and blocks that write at E+1 and every later one.
No write fires during reset, nor in the first cycle after ``rst_n_sample`` rises, because the copies
were cleared while it was low.

The design relies on the sample flop seeing the reset no later than any asynchronous clear pin of
the pipeline. A clear spoils what the copies load at E only if it arrives at least a clock-to-output
time, a logic path and a setup time before E. An arrival at the sample flop that is no later then
meets the flop's own setup with margin, so the flop captures the assertion at E. The assumption
holds because the flop is placed beside the last synchronizer stage and samples the tree at its
root, ahead of every buffer, while each clear pin lies behind the tree. An assertion that reaches
the sample flop inside its setup window can leave it metastable, but the clears then come too late
to change what any write-path register loads at E, so the write at E+1 is whole or nothing however
the flop resolves. It is one flop, so every write pin sees the same value once it has resolved, and
it has most of a cycle to do so. The same holds for ``pipe_en``, which the engine takes from one
flop and which can catch the assertion on the same edge.

``make elab`` checks the structure in the elaborated design. It takes the input cone of the state
memory's write port and of the stash flops back to the first flops and fails if any of them has an
asynchronous reset. It then ties the reset wrapper's sample flop low, folds constants and fails
unless every write enable of the memory is zero and every stash flop holds its value.

Verification
------------

``pmap_ctx_engine_checker`` is bound to the engine. It keeps a shadow of the last state written per
context ID and checks that every operation that takes state resolves exactly that state, that each
loop used it, that a learned compression packet starts afresh, that nothing is compressed from a
state other than full, that references move only on a pass, that the gaps forwarded with a
compressor state are those its windows give, and that the forwarding select is one-hot.

``pmap_ctx_engine_formal_checker`` holds the two proof properties over the engine's ports only. A
ghost bit per context records whether the compressor has written the context since it was learned
or inserted, and a compression packet on a context without it must leave as an IR. A sequential
decompressor reference, with the CRC of each candidate formed from the base term and the column
values the engine was given, predicts every verdict, drop, rebuilt field set and readout of a
context it has seen written. The proofs ``ctx_engine_none`` and ``ctx_engine_forward`` instantiate
the engine with this checker, the first with the decompressor loop and the second with the
compressor loop replaced by free outputs, so each proof carries only the loop it is about and the
forwarding both share. The checker reads a packet's unpacked fields from
``ctx_decomp_fields_s25``, because they reach it through registers without a reset.

``ctx_engine_forward`` runs in a narrow proof configuration, selected by ``PMAP_PROOF_NARROW``
on top of ``PMAP_PROOF``. The decompressor loop then decodes SN, DTS, DID and the IP ID at
``CTX_SN_FIELD_W`` (4) bits and TS_scaled at ``CTX_TS_FIELD_W`` (8) bits, and its references are
read from the state word at those widths, in the full build's layout. The implied timestamp
follows at the same widths, from ``(SN + DTS) mod 2^4`` with ``p = 8``. The harness gives the
unpacked fields at those widths, with ``k_sn`` from 1 to 4 and ``k_ts`` up to 4 or 8, checks
CRC-3 only, and leaves a free column value for every SN, DTS, DID and TS_scaled bit and for the
first two bytes of the image end, all other columns being zero. Every candidate, every row and
option of the S24 choice, the speculation on each outcome of the packet ahead, forwarding from
each of S26 to S28, the stash entry, inserts, readouts and the failure count are kept, because
only the data widths change. The reference decodes at the same widths and sums each candidate's
CRC terms in the engine's order. After elaboration the proof replaces registers whose input the
configuration holds constant by that constant, which changes them only before their first enabled
load, and no operation reaches S25 before that load.

The proof is bounded, and its assertions are judged one step late. An operation admitted in the
first enabled cycle after reset (step 1) is at S25 in step 7 and is judged in step 8. The operation
four places behind it is at S25 in step 11 and takes that state from S28, and the places between
cover the speculation on the packet at S25 and forwarding from S26 and S27, with every mix of
same-context and other operations between them. The operation five places behind reads the written
word from the memory and is judged in step 13. An operation's result depends only on the memory word
and the four operations ahead of it, so a depth of 14 (steps 0 to 13) covers every path, and no
longer history adds a case. The proof does not reach that depth within its limit (README, Known
issues).

``test-ctx_engine`` (``dv/unit/ctx_engine``) drives 60,000 operations per seed on six context IDs,
two in the stash, with random stalls, and compares every result, control field and state write with
sequential models written from the specification, with the CRC computed bit by bit over the
specification's image. The testbench forms the base term the same way and models the column helper
from single-bit CRCs. Each packet takes a random bank and the two banks give a profile different
packet intervals, so a context often finds its refresh count at or past ``N``. The run fails unless
such refreshes, UDP-RTP formats refused only by the implied timestamp test, and timestamp fits
refused only because of the high 16 bits of ``TS_scaled`` (after a jump by 1 to 3 times 2^16) all
occur. A second phase of
4,000 operations then switches to formats that send SN whole and drives sequence jumps that invert
the window ordering, so the whole-width rule is exercised on its own.

The same test checks the element offered at S26 after every operation against the decompressor
model. The profiles take every mode, the reserved code included, and ACK intervals from 0 to 6,
the far end of each context changes its mode and tag now and then, and 2% of the operations are
packets dropped with ``REASON_DROP_NO_CTX``. Before the whole-width phase, two contexts on a profile
that is O in one bank and R in the other each take an IR, 300 failing packets back to back (every
37th an IR-DYN) and 20 passing ones, so the failure count passes 16 and wraps from 255 to 240. The
run fails unless every element kind is seen in O and in R, together with mismatch ACKs in U,
interval ACKs in R, elements after a same-context packet of each outcome, NACKs past 16, the wrap,
failures counted for refused packets and no-context elements. In a directed case an IPv4 UDP-RTP
context in O with ``L`` = 3 sends a packet Y at SN ``a``, steps back to ``a - 100`` for seven
packets, so that Y's block leaves the range, and then sends a TOS change at ``a - 93`` and
``a + 1``. The late ACK of Y must be counted as stale and leave the change unconfirmed, so
``a + 2`` is the third IR-DYN, and the ACK of ``a + 2`` must confirm.

The bound checker also requires that an element is offered only in an enabled cycle, is held while
the pipeline is frozen, belongs to a decompression packet or a no-context packet at S26 and never to
a compression packet, and that a failure count of 16 or more stays there until a pass. The
sequential reference of ``pmap_ctx_engine_formal_checker`` predicts each element of a context it has
seen written and compares it at S26 (``feedback_sequential``).
