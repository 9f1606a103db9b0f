package pmap_model_crc_pkg;

  typedef struct {
    int unsigned width;
    logic [31:0] polynomial;
    logic [31:0] initial_value;
    logic [31:0] final_xor;
    bit          reflect_in;
    bit          reflect_out;
  } crc_setting_t;

  function automatic int unsigned crc_width(int index);
    case (index)
      0: return 3;
      1: return 7;
      2: return 8;
      default: return 32;
    endcase
  endfunction

  function automatic logic [31:0] width_mask(int unsigned width);
    return width >= 32 ? 32'hFFFF_FFFF : (32'h1 << width) - 1;
  endfunction

  // bit-serial register as the CRC image section defines it
  function automatic logic [31:0] crc_compute(crc_setting_t setting, byte unsigned message[$]);
    logic [31:0] mask;
    logic [31:0] register;
    logic [31:0] polynomial;
    logic [31:0] reflected;
    bit feedback;
    bit message_bit;
    mask = width_mask(setting.width);
    register = setting.initial_value & mask;
    polynomial = setting.polynomial & mask;

    foreach (message[i]) begin
      for (int b = 0; b < 8; b++) begin
        message_bit = setting.reflect_in ? message[i][b] : message[i][7-b];
        feedback = register[setting.width-1] ^ message_bit;
        register = (register << 1) & mask;
        if (feedback) register ^= polynomial;
      end
    end

    if (setting.reflect_out) begin
      reflected = '0;
      for (int b = 0; b < int'(setting.width); b++)
        reflected[b] = register[int'(setting.width)-1-b];
      register = reflected;
    end
    return (register ^ setting.final_xor) & mask;
  endfunction

  // zlib crc32, reflected table-free form
  function automatic logic [31:0] zlib_crc32(byte unsigned message[$]);
    logic [31:0] value;
    value = 32'hFFFF_FFFF;
    foreach (message[i]) begin
      value ^= 32'(message[i]);
      for (int b = 0; b < 8; b++) value = value[0] ? (value >> 1) ^ 32'hEDB8_8320 : value >> 1;
    end
    return ~value;
  endfunction

  // reflected CRC-32 of a polynomial in normal form, initial value and final XOR all ones
  function automatic logic [31:0] reflected_crc32(logic [31:0] polynomial,
                                                  byte unsigned message[$]);
    logic [31:0] reversed;
    logic [31:0] value;
    for (int b = 0; b < 32; b++) reversed[b] = polynomial[31-b];
    value = 32'hFFFF_FFFF;
    foreach (message[i]) begin
      value ^= 32'(message[i]);
      for (int b = 0; b < 8; b++) value = value[0] ? (value >> 1) ^ reversed : value >> 1;
    end
    return ~value;
  endfunction

  function automatic void check_string(ref byte unsigned message[$]);
    string text;
    text = "123456789";
    message.delete();
    for (int i = 0; i < text.len(); i++) message.push_back(text[i]);
  endfunction

endpackage
