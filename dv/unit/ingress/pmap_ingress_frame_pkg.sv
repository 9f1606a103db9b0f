package pmap_ingress_frame_pkg;
  import pmap_pkg::*;

  // one frame as the upstream source sends it
  // The fields are read by the testbench module, which the unused-signal check does not follow.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class ingress_frame;
    int unsigned   id;
    int unsigned   length;
    byte unsigned  bytes[];
    axis_user_in_t user;
    pbuf_addr_t    start;

    function new(input int unsigned frame_id, input int unsigned frame_length,
                 input axis_user_in_t frame_user);
      id = frame_id;
      length = frame_length;
      user = frame_user;
      bytes = new[frame_length];
    endfunction

    function automatic int unsigned beats();
      return (length + BEAT_BYTES - 1) / BEAT_BYTES;
    endfunction

    function automatic bit in_window();
      return beats() <= WINDOW_BEATS;
    endfunction

    // bytes past the frame end take the filler, as a source may leave any value there
    function automatic logic [DATA_W-1:0] beat_data(input int unsigned index,
                                                    input logic [DATA_W-1:0] filler);
      logic [DATA_W-1:0] data;
      data = filler;
      for (int unsigned offset = 0; offset < BEAT_BYTES; offset++) begin
        if (index * BEAT_BYTES + offset < length) begin
          data[offset*8+:8] = bytes[index*BEAT_BYTES+offset];
        end
      end
      return data;
    endfunction

    function automatic logic [KEEP_W-1:0] beat_keep(input int unsigned index);
      logic [KEEP_W-1:0] keep;
      for (int unsigned offset = 0; offset < BEAT_BYTES; offset++) begin
        keep[offset] = (index * BEAT_BYTES + offset < length);
      end
      return keep;
    endfunction

    function automatic logic [HDR_W-1:0] header();
      logic [HDR_W-1:0] vector;
      vector = '0;
      for (int unsigned offset = 0; offset < HDR_BYTES && offset < length; offset++) begin
        vector[offset*8+:8] = bytes[offset];
      end
      return vector;
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

endpackage
