module pmap_lookup_hash
  import pmap_pkg::*;
  import pmap_lookup_pkg::*;
(
    input  logic          clk,
    input  logic          pipe_en,
    input  lookup_word_t  front_hash_source_s12,
    // only the class fields of this word are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_word_t  front_hash_class_word_s15,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lookup_class_t front_hash_key_class_s15,
    output way_buckets_t  hash_front_bucket_s15
);

  // The bucket is affine in the hash image, so each way hashes every field
  // group on its own from the parser's fields and the groups the class selects
  // are folded in at S15, once the classifier has chosen mode and profile.
  typedef struct packed {
    bucket_t carrier;
    bucket_t address;
    bucket_t ports;
    bucket_t ssrc;
    bucket_t flow;
    bucket_t cid;
  } partial_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic partial_t partial_hashes(input int unsigned way, input lookup_word_t source);
    lookup_word_t group;
    partial_t     partial;

    group            = '0;
    group.carrier    = source.carrier;
    partial.carrier  = hash_linear(way, hash_image(group));

    group            = '0;
    group.protocol   = source.protocol;
    group.src_addr   = source.src_addr;
    group.dst_addr   = source.dst_addr;
    partial.address  = hash_linear(way, hash_image(group));

    group            = '0;
    group.src_port   = source.src_port;
    group.dst_port   = source.dst_port;
    partial.ports    = hash_linear(way, hash_image(group));

    group            = '0;
    group.ssrc       = source.ssrc;
    partial.ssrc     = hash_linear(way, hash_image(group));

    group            = '0;
    group.flow_label = source.flow_label;
    partial.flow     = hash_linear(way, hash_image(group));

    group            = '0;
    group.cid        = source.cid;
    partial.cid      = hash_linear(way, hash_image(group));
    return partial;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  if (WAYS > HASH_POLYNOMIALS) begin : g_ways_check
    $error("pmap_lookup_hash has a polynomial for at most four ways");
  end

  // S13 fields, S14 field groups per way
  // The fields are registered before the parity trees, which need a whole stage.
  lookup_word_t            hash_source_s13;
  partial_t     [WAYS-1:0] hash_partial_s14;
  partial_t     [WAYS-1:0] hash_partial_s15;

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      hash_source_s13 <= front_hash_source_s12;
      for (int unsigned way = 0; way < WAYS; way++) begin
        hash_partial_s14[way] <= partial_hashes(way, hash_source_s13);
      end
      hash_partial_s15 <= hash_partial_s14;
    end
  end

  // S15 fold with the class
  lookup_word_t class_group_s15;

  always_comb begin
    class_group_s15      = '0;
    class_group_s15.mode = front_hash_class_word_s15.mode;
    if (!front_hash_key_class_s15.decomp) begin
      class_group_s15.profile = front_hash_class_word_s15.profile;
      class_group_s15.kind    = front_hash_class_word_s15.kind;
      class_group_s15.ipv6    = front_hash_class_word_s15.ipv6;
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      hash_front_bucket_s15[way] = hash_linear(way, hash_image(class_group_s15)) ^
          hash_partial_s15[way].carrier ^ WAY_CONSTANTS[way];
      if (front_hash_key_class_s15.decomp) begin
        hash_front_bucket_s15[way] ^= hash_partial_s15[way].cid;
      end else begin
        hash_front_bucket_s15[way] ^= hash_partial_s15[way].address;
        if (front_hash_key_class_s15.ports) begin
          hash_front_bucket_s15[way] ^= hash_partial_s15[way].ports;
        end
        if (front_hash_key_class_s15.ssrc) begin
          hash_front_bucket_s15[way] ^= hash_partial_s15[way].ssrc;
        end
        if (front_hash_key_class_s15.flow) begin
          hash_front_bucket_s15[way] ^= hash_partial_s15[way].flow;
        end
      end
    end
  end

endmodule
