module pmap_decompress_image_tb;
  import pmap_pkg::*;
  import pmap_crc_pkg::*;
  import pmap_format_pkg::*;
  import pmap_decompress_pkg::*;

  localparam int PHASE_PACKETS = 12000;
  localparam int ERROR_LIMIT = 10;
  localparam int GENERATE_LIMIT = 1000;
  localparam int FIRST_STAGE = 15;
  localparam int LAST_STAGE = 23;
  localparam int KEY_W = CTX_KEY_WORDS * 32;

  typedef pmap_lookup_pkg::lookup_result_t lookup_result_t;
  typedef byte unsigned byte_queue_t[$];

  logic                                      clk;
  logic                                      rst_n;
  logic                                      pipe_en;
  crc_reg_raw_t        [1:0][CRC_WIDTHS-1:0] ctrl_crc_regs;
  logic                                      ctrl_bank_active;
  logic                                      ctrl_crc_generate_start;
  logic                                      crc_ctrl_generate_done;
  pkt_ctrl_t                                 class_lookup_ctrl_s15;
  phv_t                                      class_lookup_phv_s15;
  decomp_fields_t                            decomp_ctx_fields_s15;
  crc_request_t                              ir_request_s16;
  crc_result_t                               ir_result_s19;
  logic                                      ir_fail_s19;
  logic                                      lookup_decomp_bank_s20;
  lookup_result_t                            lookup_decomp_result_s20;
  crc_request_t                              base_request_s21;
  crc_result_t                               base_result_s23;
  // the compressor lane and the column helper are idle here
  /* verilator lint_off UNUSEDSIGNAL */
  crc_result_t                               out_result_s29;
  crc_columns_result_t                       columns_result_s24;
  /* verilator lint_on UNUSEDSIGNAL */

  pmap_decompress_image u_dut (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .pipe_en                        (pipe_en),
      .class_lookup_ctrl_s15          (class_lookup_ctrl_s15),
      .class_lookup_phv_s15           (class_lookup_phv_s15),
      .decomp_ctx_fields_s15          (decomp_ctx_fields_s15),
      .decompress_crc_ir_request_s16  (ir_request_s16),
      .crc_decompress_ir_result_s19   (ir_result_s19),
      .decomp_lookup_ir_fail_s19      (ir_fail_s19),
      .lookup_decomp_bank_s20         (lookup_decomp_bank_s20),
      .lookup_decomp_result_s20       (lookup_decomp_result_s20),
      .decompress_crc_base_request_s21(base_request_s21)
  );

  pmap_crc u_crc (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .pipe_en                        (pipe_en),
      .ctrl_crc_regs                  (ctrl_crc_regs),
      .ctrl_bank_active               (ctrl_bank_active),
      .ctrl_crc_generate_start        (ctrl_crc_generate_start),
      .crc_ctrl_generate_done         (crc_ctrl_generate_done),
      .decompress_crc_ir_request_s16  (ir_request_s16),
      .crc_decompress_ir_result_s19   (ir_result_s19),
      .decompress_crc_base_request_s21(base_request_s21),
      .crc_decompress_base_result_s23 (base_result_s23),
      .compress_crc_out_request_s26   ('0),
      .crc_compress_out_result_s29    (out_result_s29),
      .ctx_crc_columns_request_s23    ('0),
      .crc_ctx_columns_result_s24     (columns_result_s24)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // crc registers of one width, as software writes them
  typedef struct {
    logic [31:0] polynomial;
    logic [31:0] initial_value;
    logic [31:0] final_xor;
    bit          reflect_in;
    bit          reflect_out;
  } crc_setting_t;

  // the values an image is built from, before the image rules are applied
  typedef struct {
    int           kind;
    bit           ipv6;
    logic [7:0]   protocol;
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
    logic [19:0]  flow_label;
    logic [15:0]  src_port;
    logic [15:0]  dst_port;
    logic [31:0]  ssrc;
    bit           marker;
    logic [15:0]  sn;
    logic [15:0]  dts;
    logic [15:0]  did;
    bit           carries_ts;
    logic [31:0]  ts_scaled;
    bit           carries_length;
    logic [15:0]  ip_length;
    bit           carries_mode;
    logic [1:0]   mode;
    logic [3:0]   incarnation;
    logic [15:0]  udp_checksum;
    logic [31:0]  residue;
    logic [15:0]  stride;
    logic [6:0]   payload_type;
    logic [7:0]   tos;
    logic [7:0]   ttl;
    bit           df;
    bit           checksum_present;
    bit           padding;
  } image_fields_t;

  // one slot of the pipeline, S15 inputs, S19 inputs and the expected outcome
  // The members are read through handles, which the unused-signal check does not follow.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class item_c;
    pkt_ctrl_t             ctrl;
    phv_t                  phv;
    decomp_fields_t        fields;
    lookup_result_t        result;
    string                 name;
    bit                    ir;
    bit                    ir_fail;
    logic           [31:0] ir_crc;
    bit                    base;
    logic           [31:0] base_crc;
    int                    width_index;
    logic           [31:0] mask;
    int                    kind;
    bit                    ipv6;
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  crc_setting_t settings            [                     2] [CRC_WIDTHS];
  item_c        stage               [FIRST_STAGE:LAST_STAGE];
  int           seed;
  int           errors;
  longint       cycle;
  int           enable_percent;
  bit           traffic;
  bit           shifted;
  int           resets;

  // coverage counts
  int           ir_checked;
  int           ir_failed;
  int           base_checked;
  int           base_ir_dyn;
  int           base_compressed;
  int           base_with_ts;
  int           base_without_ts;
  int           base_with_length;
  int           base_without_length;
  int           kind_seen           [                     3];
  int           version_seen        [                     2];
  int           width_seen          [            CRC_WIDTHS];
  int           quiet_checked;
  int           mode_seen           [                     2] [         4];
  int           incarnation_seen    [                     2] [        16];
  int           no_context;

  function automatic void report_error(string message);
    errors++;
    if (errors <= ERROR_LIMIT) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // CRC as the CRC image section defines it, one message bit at a time
  function automatic logic [31:0] crc_reference(crc_setting_t setting, int width,
                                                byte_queue_t message);
    logic [31:0] mask;
    logic [31:0] value;
    logic [31:0] reversed;
    bit          feedback;
    bit          message_bit;
    mask  = (width == 32) ? 32'hFFFF_FFFF : ((32'd1 << width) - 1);
    value = setting.initial_value & mask;
    foreach (message[index]) begin
      for (int position = 0; position < 8; position++) begin
        message_bit = setting.reflect_in ? message[index][position] : message[index][7-position];
        feedback = value[width-1] ^ message_bit;
        value = (value << 1) & mask;
        if (feedback) value = value ^ (setting.polynomial & mask);
      end
    end
    if (setting.reflect_out) begin
      reversed = '0;
      for (int position = 0; position < width; position++) begin
        reversed[width-1-position] = value[position];
      end
      value = reversed;
    end
    return (value ^ setting.final_xor) & mask;
  endfunction

  function automatic void push16(ref byte_queue_t message, input logic [15:0] value);
    message.push_back(value[15:8]);
    message.push_back(value[7:0]);
  endfunction

  function automatic void push32(ref byte_queue_t message, input logic [31:0] value);
    push16(message, value[31:16]);
    push16(message, value[15:0]);
  endfunction

  // the header image, field by field in the specification's order
  function automatic byte_queue_t header_image(image_fields_t fields);
    byte_queue_t message;
    bit          udp;
    bit          rtp;
    udp = (fields.kind == 1) || (fields.kind == 2);
    rtp = fields.kind == 2;
    message.push_back({fields.kind[1:0], fields.ipv6, 5'd0});
    message.push_back(fields.protocol);
    if (fields.ipv6) begin
      for (int index = 15; index >= 0; index--) message.push_back(fields.src_addr[8*index+:8]);
      for (int index = 15; index >= 0; index--) message.push_back(fields.dst_addr[8*index+:8]);
      message.push_back({4'd0, fields.flow_label[19:16]});
      push16(message, fields.flow_label[15:0]);
    end else begin
      push32(message, fields.src_addr[31:0]);
      push32(message, fields.dst_addr[31:0]);
    end
    if (udp) begin
      push16(message, fields.src_port);
      push16(message, fields.dst_port);
    end
    if (rtp) begin
      push32(message, fields.ssrc);
      message.push_back({7'd0, fields.marker});
    end
    push16(message, fields.sn);
    push16(message, fields.dts);
    push16(message, fields.did);
    if (fields.carries_ts) push32(message, fields.ts_scaled);
    if (fields.carries_length) push16(message, fields.ip_length);
    if (fields.carries_mode) message.push_back({2'd0, fields.mode, fields.incarnation});
    push16(message, (udp && fields.checksum_present) ? fields.udp_checksum : 16'd0);
    push32(message, rtp ? fields.residue : 32'd0);
    push16(message, rtp ? fields.stride : 16'd0);
    message.push_back(rtp ? {1'b0, fields.payload_type} : 8'd0);
    message.push_back(fields.tos);
    message.push_back(fields.ttl);
    message.push_back({5'd0, fields.padding, fields.checksum_present, fields.df});
    return message;
  endfunction

  function automatic logic [31:0] width_mask(int width_index);
    case (width_index)
      0: return 32'h7;
      1: return 32'h7F;
      2: return 32'hFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic int width_bits(int width_index);
    case (width_index)
      0: return 3;
      1: return 7;
      2: return 8;
      default: return 32;
    endcase
  endfunction

  function automatic logic [31:0] model_crc(item_c item, image_fields_t fields);
    crc_setting_t setting;
    setting = settings[item.ctrl.bank][item.width_index];
    return crc_reference(setting, width_bits(item.width_index), header_image(fields));
  endfunction

  function automatic logic [127:0] random128();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // random static fields of a flow, as an IR or the key word would hold them
  function automatic image_fields_t random_flow(int kind, bit ipv6);
    image_fields_t fields;
    fields = '{default: '0};
    fields.kind = kind;
    fields.ipv6 = ipv6;
    fields.protocol = 8'($urandom());
    fields.src_addr = ipv6 ? random128() : 128'($urandom());
    fields.dst_addr = ipv6 ? random128() : 128'($urandom());
    fields.flow_label = ipv6 ? 20'($urandom()) : '0;
    if (kind != 0) begin
      fields.src_port = 16'($urandom());
      fields.dst_port = 16'($urandom());
    end
    if (kind == 2) fields.ssrc = $urandom();
    return fields;
  endfunction

  // key word in the software layout of the Key word section
  function automatic logic [KEY_W-1:0] key_word(image_fields_t fields);
    logic [KEY_W-1:0] key;
    key = '0;
    key[15:0] = 16'($urandom());
    key[18:16] = 3'($urandom());
    key[20:19] = 2'd2;
    key[22:21] = 2'(fields.kind);
    key[23] = fields.ipv6;
    key[31] = 1'b1;
    key[32+:8] = 8'($urandom());
    key[40+:8] = fields.protocol;
    key[48+:15] = 15'($urandom());
    key[64+:16] = fields.src_port;
    key[80+:16] = fields.dst_port;
    key[96+:32] = fields.ssrc;
    for (int word = 0; word < 4; word++) begin
      key[(4+word)*32+:32] = fields.src_addr[(3-word)*32+:32];
      key[(8+word)*32+:32] = fields.dst_addr[(3-word)*32+:32];
    end
    key[12*32+:20] = fields.flow_label;
    return key;
  endfunction

  function automatic pkt_ctrl_t packet_ctrl(mode_e mode);
    pkt_ctrl_t ctrl;
    ctrl = pkt_ctrl_t'({
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    });
    ctrl.valid = 1'b1;
    ctrl.maint_op = MAINT_NONE;
    ctrl.drop = 1'b0;
    ctrl.mode = mode;
    return ctrl;
  endfunction

  function automatic phv_t noise_phv();
    phv_t phv;
    phv = '0;
    for (int index = 0; index < ($bits(phv_t) + 31) / 32; index++) begin
      phv = (phv << 32) | phv_t'($urandom());
    end
    return phv;
  endfunction

  function automatic decomp_fields_t noise_fields();
    decomp_fields_t fields;
    fields = '0;
    for (int index = 0; index < ($bits(decomp_fields_t) + 31) / 32; index++) begin
      fields = (fields << 32) | decomp_fields_t'($urandom());
    end
    return fields;
  endfunction

  function automatic lookup_result_t noise_result();
    lookup_result_t result;
    result = '0;
    for (int index = 0; index < ($bits(lookup_result_t) + 31) / 32; index++) begin
      result = (result << 32) | lookup_result_t'($urandom());
    end
    return result;
  endfunction

  function automatic item_c idle_item();
    item_c item;
    item = new();
    item.ctrl = '0;
    item.phv = noise_phv();
    item.fields = noise_fields();
    item.fields.valid = 1'b0;
    item.result = noise_result();
    item.name = "idle";
    return item;
  endfunction

  // a decompression IR, its embedded headers in the header vector
  function automatic item_c ir_item();
    item_c                item;
    image_fields_t        fields;
    int                   kind;
    bit                   ipv6;
    logic          [15:0] ip_id;
    logic          [31:0] noise;
    item = new();
    kind = $urandom_range(0, 2);
    ipv6 = 1'($urandom());
    fields = random_flow(kind, ipv6);
    item.width_index = ($urandom_range(0, 1) == 1) ? 3 : 2;
    item.mask = width_mask(item.width_index);

    fields.sn = 16'($urandom());
    ip_id = ipv6 ? 16'd0 : 16'($urandom());
    if (kind == 2) begin
      fields.marker = 1'($urandom());
      fields.ts_scaled = $urandom();
      fields.stride = ($urandom_range(0, 3) == 0) ? 16'd0 : 16'($urandom());
      fields.residue = $urandom();
      fields.payload_type = 7'($urandom());
      fields.padding = 1'($urandom());
      fields.dts = fields.ts_scaled[15:0] - fields.sn;
    end
    fields.did = ipv6 ? 16'd0 : ip_id - fields.sn;
    fields.carries_ts = 1'b1;
    fields.carries_length = 1'b1;
    fields.ip_length = 16'($urandom());
    fields.carries_mode = 1'b1;
    fields.mode = 2'($urandom());
    fields.incarnation = 4'($urandom());
    fields.tos = 8'($urandom());
    fields.ttl = 8'($urandom());
    fields.df = ipv6 ? 1'b0 : 1'($urandom());
    if (kind != 0) begin
      fields.udp_checksum = ($urandom_range(0, 2) == 0) ? 16'd0 : 16'($urandom());
    end
    fields.checksum_present = fields.udp_checksum != 0;

    item.ctrl = packet_ctrl(MODE_DECOMPRESS);
    item.phv = noise_phv();
    item.phv.ip.version6 = ipv6;
    item.phv.ip.protocol = fields.protocol;
    item.phv.ip.tos = fields.tos;
    item.phv.ip.ttl = fields.ttl;
    item.phv.ip.length = fields.ip_length;
    item.phv.ip.ip_id = ip_id;
    item.phv.ip.flow_label = ipv6 ? fields.flow_label : item.phv.ip.flow_label;
    // an IPv4 address sits in the low word; the rest of the vector field is noise here
    item.phv.ip.src_addr = ipv6 ? fields.src_addr : {item.phv.ip.src_addr[127:32],
                                                     fields.src_addr[31:0]};
    item.phv.ip.dst_addr = ipv6 ? fields.dst_addr : {item.phv.ip.dst_addr[127:32],
                                                     fields.dst_addr[31:0]};
    if (kind != 0) begin
      item.phv.udp.src_port = fields.src_port;
      item.phv.udp.dst_port = fields.dst_port;
      item.phv.udp.checksum = fields.udp_checksum;
    end
    if (kind == 2) begin
      item.phv.rtp.ssrc = fields.ssrc;
      item.phv.rtp.marker = fields.marker;
      item.phv.rtp.payload_type = fields.payload_type;
      item.phv.rtp.padding = fields.padding;
      item.phv.rtp.sequence_number = fields.sn;
    end

    item.ir = 1'b1;
    item.ir_crc = model_crc(item, fields);
    noise = 32'($urandom());
    item.ir_fail = ($urandom_range(0, 3) == 0) && ((noise & item.mask) != 0);

    // the record as the unpack leaves it
    item.fields = '0;
    item.fields.valid = 1'b1;
    item.fields.packet_type = PACKET_IR;
    item.fields.crc_index = decomp_crc_index_e'(item.width_index);
    item.fields.carries_length = 1'b1;
    item.fields.carries_marker = kind == 2;
    item.fields.carries_ip_id = !ipv6;
    item.fields.carries_ts = kind == 2;
    item.fields.k_sn = K_SN_W'(16);
    item.fields.k_ts = K_TS_W'(32);
    item.fields.sn = fields.sn;
    item.fields.ts_scaled = fields.ts_scaled;
    item.fields.ip_id = ip_id;
    item.fields.crc = item.ir_fail ? (item.ir_crc ^ (noise & item.mask)) : item.ir_crc;
    item.fields.marker = fields.marker;
    item.fields.ip_length = fields.ip_length;
    item.fields.udp_checksum = fields.udp_checksum;
    item.fields.length = 7'd16 + 7'($urandom_range(20, 60));
    item.fields.dynamic.kind = decomp_kind_e'(kind);
    item.fields.dynamic.ipv6 = ipv6;
    item.fields.dynamic.checksum_present = fields.checksum_present;
    item.fields.dynamic.padding = fields.padding;
    item.fields.dynamic.df = fields.df;
    item.fields.dynamic.tos = fields.tos;
    item.fields.dynamic.ttl = fields.ttl;
    item.fields.dynamic.payload_type = fields.payload_type;
    item.fields.dynamic.stride = fields.stride;
    item.fields.dynamic.residue = fields.residue;
    item.fields.dynamic.dts = fields.dts;
    item.fields.dynamic.did = fields.did;
    item.fields.dynamic.mode = fb_mode_e'(fields.mode);
    item.fields.dynamic.incarnation = fields.incarnation;
    // bits above a CRC-8 never reach the compare
    if ((item.width_index == 2) && ($urandom_range(0, 4) == 0)) begin
      item.fields.crc[31:8] = 24'($urandom());
    end

    item.result = noise_result();
    item.name   = $sformatf("IR kind %0d ipv6 %0d crc index %0d", kind, ipv6, item.width_index);
    item.kind   = kind;
    item.ipv6   = ipv6;
    return item;
  endfunction

  // an IR-DYN or compressed packet on a context whose key word the lookup returns
  function automatic item_c context_item(bit compressed);
    item_c                item;
    image_fields_t        fields;
    int                   kind;
    bit                   ipv6;
    logic          [15:0] ip_id;
    int                   k_ts;
    item = new();
    kind = $urandom_range(0, 2);
    ipv6 = 1'($urandom());
    fields = random_flow(kind, ipv6);
    item.width_index = compressed ? $urandom_range(0, 3) : (($urandom_range(0, 1) == 1) ? 3 : 2);
    item.mask = width_mask(item.width_index);
    item.ctrl = packet_ctrl(MODE_DECOMPRESS);
    item.phv = noise_phv();
    item.fields = '0;
    item.fields.valid = 1'b1;
    item.fields.crc_index = decomp_crc_index_e'(item.width_index);
    item.fields.format = 4'($urandom());
    item.fields.cid = 15'($urandom());
    item.fields.crc = $urandom();

    if (compressed) begin
      // sequence fields and the dynamic part are the engine's; the base leaves them zero
      k_ts = 0;
      if ((kind == 2) && ($urandom_range(0, 1) == 1)) begin
        k_ts = ($urandom_range(0, 3) == 0) ? 32 : $urandom_range(1, 16);
      end
      item.fields.packet_type = PACKET_COMPRESSED;
      item.fields.carries_length = 1'($urandom());
      item.fields.carries_marker = (kind == 2) && ($urandom_range(0, 1) == 1);
      item.fields.carries_ip_id = !ipv6 && ($urandom_range(0, 1) == 1);
      item.fields.carries_ts = k_ts != 0;
      item.fields.k_sn = K_SN_W'($urandom_range(1, 16));
      item.fields.k_ts = K_TS_W'(k_ts);
      item.fields.sn = 16'($urandom());
      item.fields.ts_scaled = $urandom();
      item.fields.ip_id = 16'($urandom());
      item.fields.marker = item.fields.carries_marker && ($urandom_range(0, 1) == 1);
      item.fields.ip_length = item.fields.carries_length ? 16'($urandom()) : 16'd0;
      item.fields.udp_checksum = 16'($urandom());
      item.fields.length = 7'($urandom_range(4, 19));
      item.fields.dynamic = decomp_dynamic_t'({
        $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
      });
      fields.marker = item.fields.marker;
      fields.carries_ts = item.fields.carries_ts;
      fields.carries_length = item.fields.carries_length;
      fields.ip_length = item.fields.ip_length;
    end else begin
      fields.sn = 16'($urandom());
      ip_id = ipv6 ? 16'd0 : 16'($urandom());
      fields.tos = 8'($urandom());
      fields.ttl = 8'($urandom());
      fields.df = ipv6 ? 1'b0 : 1'($urandom());
      if (kind == 2) begin
        fields.marker = 1'($urandom());
        fields.ts_scaled = $urandom();
        fields.stride = 16'($urandom());
        fields.residue = $urandom();
        fields.payload_type = 7'($urandom());
        fields.padding = 1'($urandom());
        fields.dts = fields.ts_scaled[15:0] - fields.sn;
      end else if ($urandom_range(0, 4) == 0) begin
        // the image takes none of these for kinds other than UDP-RTP
        fields.stride = 16'($urandom());
        fields.residue = $urandom();
        fields.payload_type = 7'($urandom());
      end
      fields.did = ipv6 ? 16'd0 : ip_id - fields.sn;
      fields.carries_ts = 1'b1;
      fields.carries_length = 1'b1;
      fields.ip_length = 16'($urandom());
      fields.carries_mode = 1'b1;
      fields.mode = 2'($urandom());
      fields.incarnation = 4'($urandom());
      fields.checksum_present = (kind != 0) ? 1'($urandom()) : ($urandom_range(0, 4) == 0);
      fields.udp_checksum = fields.checksum_present ? 16'($urandom()) : 16'd0;

      item.fields.packet_type = PACKET_IR_DYN;
      item.fields.carries_length = 1'b1;
      item.fields.carries_marker = 1'b1;
      item.fields.carries_ip_id = !ipv6;
      item.fields.carries_ts = kind == 2;
      item.fields.k_sn = K_SN_W'(16);
      item.fields.k_ts = K_TS_W'(32);
      item.fields.sn = fields.sn;
      item.fields.ts_scaled = fields.ts_scaled;
      item.fields.ip_id = ip_id;
      item.fields.marker = fields.marker;
      item.fields.ip_length = fields.ip_length;
      item.fields.udp_checksum = fields.udp_checksum;
      item.fields.length = 7'($urandom_range(25, 30));
      item.fields.dynamic.kind = decomp_kind_e'(kind);
      item.fields.dynamic.ipv6 = ipv6;
      item.fields.dynamic.checksum_present = fields.checksum_present;
      item.fields.dynamic.padding = fields.padding;
      item.fields.dynamic.df = fields.df;
      item.fields.dynamic.tos = fields.tos;
      item.fields.dynamic.ttl = fields.ttl;
      item.fields.dynamic.payload_type = fields.payload_type;
      item.fields.dynamic.stride = fields.stride;
      item.fields.dynamic.residue = fields.residue;
      item.fields.dynamic.dts = fields.dts;
      item.fields.dynamic.did = fields.did;
      item.fields.dynamic.mode = fb_mode_e'(fields.mode);
      item.fields.dynamic.incarnation = fields.incarnation;
    end

    item.result = noise_result();
    item.result.valid = 1'b1;
    item.result.ctx_valid = $urandom_range(0, 9) != 0;
    item.result.key = key_word(fields);
    item.base = item.result.ctx_valid;
    item.base_crc = model_crc(item, fields);
    item.name = $sformatf(
        "%s kind %0d ipv6 %0d crc index %0d ts %0d length %0d",
        compressed ? "compressed" : "IR-DYN",
        kind,
        ipv6,
        item.width_index,
        fields.carries_ts,
        fields.carries_length
    );
    item.kind = kind;
    item.ipv6 = ipv6;
    return item;
  endfunction

  // packets that must not ask for any CRC
  function automatic item_c quiet_item();
    item_c item;
    int    choice;
    choice = $urandom_range(0, 5);
    item = ($urandom_range(0, 1) == 0) ? ir_item() : context_item(1'($urandom()));
    item.ir = 1'b0;
    item.ir_fail = 1'b0;
    item.base = 1'b0;
    item.result.ctx_valid = 1'b1;
    case (choice)
      0: item.ctrl.mode = MODE_COMPRESS;
      1: item.ctrl.mode = MODE_PASS;
      2: item.ctrl.drop = 1'b1;
      3: item.ctrl.maint_op = maint_op_e'($urandom_range(1, 4));
      4: item.fields.format_error = 1'b1;
      default: begin
        item.fields.packet_type  = PACKET_UNUSED;
        item.fields.format_error = 1'b1;
      end
    endcase
    item.name = $sformatf("quiet %0d", choice);
    return item;
  endfunction

  function automatic item_c next_item();
    int choice;
    if (!traffic) return idle_item();
    choice = $urandom_range(0, 99);
    if (choice < 10) return idle_item();
    if (choice < 40) return ir_item();
    if (choice < 60) return context_item(1'b0);
    if (choice < 85) return context_item(1'b1);
    return quiet_item();
  endfunction

  // s15 and s20 inputs from the slots
  function automatic void drive_inputs();
    class_lookup_ctrl_s15 = stage[FIRST_STAGE].ctrl;
    class_lookup_phv_s15 = stage[FIRST_STAGE].phv;
    decomp_ctx_fields_s15 = stage[FIRST_STAGE].fields;
    lookup_decomp_bank_s20 = stage[20].ctrl.bank;
    lookup_decomp_result_s20 = stage[20].result;
  endfunction

  // every cycle is checked; the counts take each packet once, when it moves
  function automatic void check_outputs();
    item_c at_s16;
    item_c at_s19;
    item_c at_s21;
    item_c at_s23;
    at_s16 = stage[16];
    at_s19 = stage[19];
    at_s21 = stage[21];
    at_s23 = stage[23];

    if (ir_request_s16.valid !== at_s16.ir) begin
      report_error($sformatf("IR request valid %b for %s", ir_request_s16.valid, at_s16.name));
    end

    if (ir_fail_s19 !== at_s19.ir_fail) begin
      report_error($sformatf(
                   "IR fail %b, expected %b, for %s (received %h, lane %h, model %h)",
                   ir_fail_s19,
                   at_s19.ir_fail,
                   at_s19.name,
                   at_s19.fields.crc,
                   ir_result_s19.value,
                   at_s19.ir_crc
                   ));
    end
    if (at_s19.ir) begin
      if (!ir_result_s19.valid || ((ir_result_s19.value & at_s19.mask) !== at_s19.ir_crc)) begin
        report_error(
            $sformatf(
            "IR image CRC %h, model %h, for %s", ir_result_s19.value, at_s19.ir_crc, at_s19.name));
      end else if (shifted) begin
        ir_checked++;
        if (at_s19.ir_fail) ir_failed++;
        kind_seen[at_s19.kind]++;
        version_seen[at_s19.ipv6]++;
        width_seen[at_s19.width_index]++;
        mode_seen[1][at_s19.fields.dynamic.mode]++;
        incarnation_seen[1][at_s19.fields.dynamic.incarnation]++;
      end
    end

    if (base_request_s21.valid !== at_s21.base) begin
      report_error($sformatf("base request valid %b for %s", base_request_s21.valid, at_s21.name));
    end
    if (shifted && !at_s21.base && !at_s21.ir && at_s21.ctrl.valid) begin
      if (at_s21.fields.valid && (at_s21.fields.packet_type != PACKET_IR) &&
          !at_s21.result.ctx_valid) begin
        no_context++;
      end else begin
        quiet_checked++;
      end
    end

    if (at_s23.base) begin
      if (!base_result_s23.valid || ((base_result_s23.value & at_s23.mask) !== at_s23.base_crc)) begin
        report_error(
            $sformatf(
            "base term %h, model %h, for %s", base_result_s23.value, at_s23.base_crc, at_s23.name));
      end else if (shifted) begin
        base_checked++;
        kind_seen[at_s23.kind]++;
        version_seen[at_s23.ipv6]++;
        width_seen[at_s23.width_index]++;
        if (at_s23.fields.packet_type == PACKET_IR_DYN) begin
          base_ir_dyn++;
          mode_seen[0][at_s23.fields.dynamic.mode]++;
          incarnation_seen[0][at_s23.fields.dynamic.incarnation]++;
        end else begin
          base_compressed++;
          if (at_s23.fields.carries_ts) base_with_ts++;
          else base_without_ts++;
          if (at_s23.fields.carries_length) base_with_length++;
          else base_without_length++;
        end
      end
    end
  endfunction

  // one cycle: advance the slots that the last edge moved, check, drive the next cycle
  task automatic step();
    @(negedge clk);
    cycle++;
    shifted = rst_n && pipe_en;
    if (shifted) begin
      for (int index = LAST_STAGE; index > FIRST_STAGE; index--) stage[index] = stage[index-1];
      stage[FIRST_STAGE] = next_item();
    end
    if (rst_n) check_outputs();
    drive_inputs();
    pipe_en = $urandom_range(0, 99) < enable_percent;
  endtask

  task automatic clear_stages();
    for (int index = FIRST_STAGE; index <= LAST_STAGE; index++) stage[index] = idle_item();
    drive_inputs();
  endtask

  task automatic run_traffic(int steps);
    int moves;
    enable_percent = $urandom_range(50, 95);
    traffic = 1'b1;
    repeat (steps) step();
    traffic = 1'b0;
    moves   = 0;
    while (moves <= LAST_STAGE - FIRST_STAGE) begin
      step();
      if (shifted) moves++;
    end
  endtask

  function automatic crc_setting_t random_setting(int width_index);
    crc_setting_t setting;
    logic [31:0] mask;
    mask = width_mask(width_index);
    setting.polynomial = $urandom() & mask;
    setting.initial_value = $urandom() & mask;
    setting.final_xor = $urandom() & mask;
    setting.reflect_in = 1'($urandom());
    setting.reflect_out = 1'($urandom());
    return setting;
  endfunction

  // the example settings of the CRC image section
  function automatic crc_setting_t example_setting(int width_index);
    crc_setting_t setting;
    case (width_index)
      0: setting = '{32'h3, 32'h7, 32'h0, 1'b1, 1'b1};
      1: setting = '{32'h4F, 32'h7F, 32'h00, 1'b1, 1'b1};
      2: setting = '{32'h07, 32'hFF, 32'h00, 1'b1, 1'b1};
      default: setting = '{32'h04C1_1DB7, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b1, 1'b1};
    endcase
    return setting;
  endfunction

  task automatic generate_bank(logic bank);
    crc_reg_raw_t [1:0][CRC_WIDTHS-1:0] words;
    int                                 waited;
    words = ctrl_crc_regs;
    for (int width = 0; width < CRC_WIDTHS; width++) begin
      words[bank][width] = {
        30'd0,
        settings[bank][width].reflect_out,
        settings[bank][width].reflect_in,
        settings[bank][width].final_xor,
        settings[bank][width].initial_value,
        settings[bank][width].polynomial
      };
    end
    @(negedge clk);
    ctrl_crc_regs = words;
    ctrl_bank_active = !bank;
    @(negedge clk);
    ctrl_crc_generate_start = 1'b1;
    @(negedge clk);
    ctrl_crc_generate_start = 1'b0;
    waited = 0;
    while (!crc_ctrl_generate_done && (waited < GENERATE_LIMIT)) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= GENERATE_LIMIT) report_error("constant generator never finished");
  endtask

  task automatic load_settings(bit example);
    for (int width = 0; width < CRC_WIDTHS; width++) begin
      settings[0][width] = example ? example_setting(width) : random_setting(width);
      settings[1][width] = random_setting(width);
    end
    generate_bank(1'b0);
    generate_bank(1'b1);
  endtask

  // A reset clears the generated constants, so every CRC is zero until the next generation,
  // and the model follows with all-zero settings. The first cycle after reset carries a packet.
  task automatic reset_with_packet();
    rst_n = 1'b0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int width = 0; width < CRC_WIDTHS; width++) settings[bank][width] = '{0, 0, 0, 0, 0};
    end
    traffic = 1'b1;
    clear_stages();
    repeat (2) @(negedge clk);
    stage[FIRST_STAGE] = next_item();
    drive_inputs();
    pipe_en = 1'b1;
    rst_n   = 1'b1;
    resets++;
  endtask

  task automatic reset_in_traffic(int steps);
    traffic = 1'b1;
    repeat (steps) step();
    #2 reset_with_packet();
  endtask

  // reference against the check values of the example settings
  function automatic void check_reference();
    byte_queue_t message;
    logic [31:0] expected[CRC_WIDTHS] = '{32'h6, 32'h53, 32'hD0, 32'hCBF4_3926};
    logic [31:0] value;
    for (int index = 0; index < 9; index++) message.push_back(8'h31 + 8'(index));
    for (int width = 0; width < CRC_WIDTHS; width++) begin
      value = crc_reference(example_setting(width), width_bits(width), message);
      if (value !== expected[width]) begin
        report_error($sformatf("reference CRC index %0d gives %h on the check string", width, value
                     ));
      end
    end
  endfunction

  initial begin
    string summary;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_reference();

    rst_n = 1'b0;
    pipe_en = 1'b0;
    ctrl_crc_regs = '0;
    ctrl_bank_active = 1'b0;
    ctrl_crc_generate_start = 1'b0;
    enable_percent = 80;
    clear_stages();
    repeat (3) @(negedge clk);
    reset_with_packet();
    run_traffic(200);

    load_settings(1'b1);
    run_traffic(PHASE_PACKETS);
    load_settings(1'b0);
    reset_in_traffic($urandom_range(PHASE_PACKETS / 4, PHASE_PACKETS / 2));
    run_traffic(200);
    load_settings(1'b0);
    run_traffic(PHASE_PACKETS);

    if (ir_checked == 0 || ir_failed == 0 || ir_failed == ir_checked) begin
      report_error($sformatf(
                   "IR verdicts not covered: %0d checked, %0d failed", ir_checked, ir_failed));
    end
    if (base_ir_dyn == 0 || base_compressed == 0) report_error("base terms not covered");
    if ((base_with_ts == 0) || (base_without_ts == 0) || (base_with_length == 0) ||
        (base_without_length == 0)) begin
      report_error("formats with and without the timestamp and length not covered");
    end
    for (int kind = 0; kind < 3; kind++) begin
      if (kind_seen[kind] == 0) report_error($sformatf("kind %0d not covered", kind));
    end
    if ((version_seen[0] == 0) || (version_seen[1] == 0)) report_error("IP versions not covered");
    for (int width = 0; width < CRC_WIDTHS; width++) begin
      if (width_seen[width] == 0) report_error($sformatf("CRC index %0d not covered", width));
    end
    if ((quiet_checked == 0) || (no_context == 0)) report_error("quiet packets not covered");
    for (int index = 0; index < 2; index++) begin
      for (int mode = 0; mode < 4; mode++) begin
        if (mode_seen[index][mode] == 0) begin
          report_error($sformatf("%s mode %0d not covered", (index == 0) ? "IR-DYN" : "IR", mode));
        end
      end
      for (int tag = 0; tag < 16; tag++) begin
        if (incarnation_seen[index][tag] == 0) begin
          report_error($sformatf(
                       "%s incarnation tag %0d not covered", (index == 0) ? "IR-DYN" : "IR", tag));
        end
      end
    end
    if (resets < 2) report_error("no reset under traffic");

    if (errors == 0) begin
      summary = $sformatf(
          "seed=%0d ir=%0d ir_fail=%0d base=%0d ir_dyn=%0d compressed=%0d",
          seed,
          ir_checked,
          ir_failed,
          base_checked,
          base_ir_dyn,
          base_compressed
      );
      summary = {
        summary,
        $sformatf(
            " widths=%0d/%0d/%0d/%0d quiet=%0d no_context=%0d resets=%0d cycles=%0d",
            width_seen[0],
            width_seen[1],
            width_seen[2],
            width_seen[3],
            quiet_checked,
            no_context,
            resets,
            cycle
        )
      };
      $display("PASS decompress_image %s", summary);
    end else begin
      $display("FAIL decompress_image seed=%0d errors=%0d ir=%0d base=%0d", seed, errors,
               ir_checked, base_checked);
    end
    $finish;
  end

endmodule
