// Weight reads from czf_seq into czf_wmem, and the active bank that guards the weight writes.
interface czf_wread_if;
  import czf_pkg::*;

  localparam int WREAD_LAT = 3;  // rd_en to the word pair

  logic               rd_en;
  logic               rd_bank;  // bank of the tone's PPDU
  logic [GROUP_W-1:0] rd_addr;  // group g
  logic               rd_blend;  // alpha nonzero, so w1 is the word of group g + 1
  logic               active_bank;
  logic               write_dropped;  // pulse, a write to the active or busy bank was refused

  modport seq(
      output rd_en,
      output rd_bank,
      output rd_addr,
      output rd_blend,
      output active_bank,
      input write_dropped
  );

  modport wmem(
      input rd_en,
      input rd_bank,
      input rd_addr,
      input rd_blend,
      input active_bank,
      output write_dropped
  );

endinterface
