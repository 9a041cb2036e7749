// Tone-map reads from czf_seq into the slots held by czf_regs, and the slot references that lock them.
interface czf_tmap_if;
  import czf_pkg::*;

  localparam int TMAP_LAT = 2;  // rd_en to rd_data

  logic                     rd_en;
  logic        [SLOT_W-1:0] rd_slot;
  logic        [TONE_W-1:0] rd_tone;
  tmap_entry_t              rd_data;
  logic        [ NSLOT-1:0] slot_ref;  // named by a READY or USED bank or a PPDU configuration

  modport seq(output rd_en, output rd_slot, output rd_tone, input rd_data, output slot_ref);
  modport regs(input rd_en, input rd_slot, input rd_tone, output rd_data, input slot_ref);

endinterface
