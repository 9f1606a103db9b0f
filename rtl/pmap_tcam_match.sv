module pmap_tcam_match #(
    parameter int unsigned KEY_W   = 20,
    parameter int unsigned ENTRIES = 16
) (
    input  logic [ENTRIES-1:0][KEY_W-1:0] entry_key,
    input  logic [ENTRIES-1:0][KEY_W-1:0] entry_mask,
    input  logic [ENTRIES-1:0]            entry_valid,
    input  logic [  KEY_W-1:0]            key,
    output logic [ENTRIES-1:0]            match
);

  // a mask bit of one compares the key bit
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      match[entry] = entry_valid[entry] && (((key ^ entry_key[entry]) & entry_mask[entry]) == '0);
    end
  end

endmodule
