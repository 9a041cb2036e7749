// Descriptor-table reads from czf_unpack and the layout registers, served by czf_regs.
interface czf_desc_if;
  import czf_pkg::*;

  localparam int DESC_LAT = 2;  // rd_en to rd_data

  logic rd_en;
  logic [LAYOUT_W-1:0] rd_layout;
  logic [FIELD_W-2:0] rd_pair;  // entries 2*rd_pair and 2*rd_pair+1
  logic [1:0][$bits(desc_entry_t)-1:0] rd_data;
  layout_cfg_t [NLAYOUT-1:0] layout_cfg;

  modport regs(input rd_en, input rd_layout, input rd_pair, output rd_data, output layout_cfg);

  modport unpack(output rd_en, output rd_layout, output rd_pair, input rd_data, input layout_cfg);

  modport mon(input layout_cfg);

endinterface
