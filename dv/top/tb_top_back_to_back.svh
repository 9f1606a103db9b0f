  // steady-state format of the repairing profile: 8 bits of SN then the CRC-8 in byte 4
  localparam int unsigned BACK_TO_BACK_FORMAT = 7;
  localparam int unsigned BACK_TO_BACK_CRC_BYTE = 4;
  localparam int unsigned BACK_TO_BACK_WRAP = 256;

  function automatic ctx_packet far_end(ctx_packet packet, int port, int gap, bit corrupt);
    pmap_frame frame;
    byte unsigned data[];
    data = new[packet.out.size()];
    foreach (packet.out[i]) data[i] = packet.out[i];
    if (corrupt) data[BACK_TO_BACK_CRC_BYTE] = ~data[BACK_TO_BACK_CRC_BYTE];
    frame = new(port, CARRIER_DECOMPRESS, port[0], gap, data, packet.original.case_name,
                packet.original.case_index);
    packet.peer = ctx_send(frame, packet.original);
    return packet.peer;
  endfunction

  task automatic feed_far_end(ctx_packet flow[$], int first, int last);
    for (int i = first; i <= last; i++) void'(far_end(flow[i], 1, 0, 1'b0));
    drain(100000);
    for (int i = first; i <= last; i++)
      check(ctx_reconstructed(flow[i]), $sformatf("%s fed in order was not rebuilt",
                                                  flow[i].name()));
  endtask

  // The predecessor completes its window one cycle before the packet behind it, on the other
  // port. The first slot after that goes to the predecessor whether it owns it or borrows it,
  // and the next to the follower the same way, so they enter S0 in consecutive cycles.
  task automatic back_to_back_pair(ctx_packet predecessor, ctx_packet follower, int port,
                                   bit corrupt, crc_outcome_e expected, ref int covered[string]);
    ctx_packet first;
    ctx_packet second;
    string label;
    label = $sformatf("%s on port %0d, then %s", expected.name(), port, follower.name());
    if (corrupt && !(predecessor.packet_type() == int'(PMAP_PACKET_COMPRESSED) &&
                     int'(predecessor.meta.format) == BACK_TO_BACK_FORMAT)) begin
      fail($sformatf("%s: not in format %0d, its CRC byte is unknown", predecessor.name(),
                     BACK_TO_BACK_FORMAT));
      return;
    end
    first = far_end(predecessor, port, 1, corrupt);
    second = far_end(follower, 1 - port, 2, 1'b0);
    drain(100000);

    check(first.released && second.released &&
          second.admit_cycle - first.admit_cycle == 1,
          $sformatf("%s: admitted %0d enabled cycles apart, expected back to back", label,
                    second.admit_cycle - first.admit_cycle));
    if (expected == CRC_FAIL)
      check(first.released && first.dropped,
            $sformatf("%s: the corrupted packet was not dropped", label));
    else
      check(first.delivered && first.meta.crc_outcome == expected && first.same_as_original(),
            $sformatf("%s: the predecessor left with %s, rebuilt %0b", label,
                      first.meta.crc_outcome.name(), first.same_as_original()));
    check(second.delivered && second.meta.crc_outcome == CRC_PASS && second.same_as_original(),
          $sformatf("%s: the packet behind left with %s, rebuilt %0b", label,
                    second.meta.crc_outcome.name(), second.same_as_original()));
    if (second.admit_cycle - first.admit_cycle == 1)
      covered[$sformatf("%s from port %0d", expected.name(), port)] = 1;
  endtask

  // One decompressor context takes pairs of its packets in consecutive cycles from the two ports,
  // the first of each pair ending in each outcome of the speculation: a pass, a repair on each
  // candidate and a CRC failure. The repair on the stride correction is the last candidate.
  task automatic test_decomp_back_to_back();
    pmap_frame frames[$];
    ctx_packet flow[$];
    int covered[string];
    int wrap_first;
    int wrap_second;

    ctx_start("back_to_back", frames);
    for (int p = 0; p < PORTS; p++) set_port_traffic(p, 0, 0, 100, 0);
    ctx_queue(frames, flow);
    tx_enable = '{1'b1, 1'b1};
    drain(200000);
    void'(ctx_check_compressed(flow));
    if (flow.size() != 600) begin
      fail($sformatf("back_to_back holds %0d packets, expected 600", flow.size()));
      return;
    end

    feed_far_end(flow, 0, 9);
    back_to_back_pair(flow[10], flow[11], 0, 1'b0, CRC_PASS, covered);
    back_to_back_pair(flow[12], flow[13], 1, 1'b0, CRC_PASS, covered);

    // the references stay where the packet ahead of the failure left them
    back_to_back_pair(flow[14], flow[15], 0, 1'b1, CRC_FAIL, covered);
    back_to_back_pair(flow[16], flow[17], 1, 1'b1, CRC_FAIL, covered);

    // a packet overtaken by its successor decodes against the previous reference
    feed_far_end(flow, 19, 19);
    back_to_back_pair(flow[18], flow[20], 0, 1'b0, CRC_REPAIR_PREV, covered);
    feed_far_end(flow, 22, 22);
    back_to_back_pair(flow[21], flow[23], 1, 1'b0, CRC_REPAIR_PREV, covered);

    // a loss of exactly 2**k_sn packets
    wrap_first = 23 + int'(BACK_TO_BACK_WRAP) + 1;
    back_to_back_pair(flow[wrap_first], flow[wrap_first+1], 0, 1'b0, CRC_REPAIR_WRAP, covered);
    wrap_second = wrap_first + 1 + int'(BACK_TO_BACK_WRAP) + 1;
    back_to_back_pair(flow[wrap_second], flow[wrap_second+1], 1, 1'b0, CRC_REPAIR_WRAP, covered);

    // the IP ID offset returns in the two packets withheld, so only the stride candidate passes
    feed_far_end(flow, wrap_second + 2, 554);
    back_to_back_pair(flow[557], flow[558], 0, 1'b0, CRC_REPAIR_STRIDE, covered);
    feed_far_end(flow, 559, 579);
    back_to_back_pair(flow[582], flow[583], 1, 1'b0, CRC_REPAIR_STRIDE, covered);
    feed_far_end(flow, 584, 599);

    $display("INFO back to back: %0d of 10 predecessor outcomes and ports covered",
             covered.size());
    check(covered.size() == 10, $sformatf("%0d of 10 back-to-back cases covered", covered.size()));
  endtask
