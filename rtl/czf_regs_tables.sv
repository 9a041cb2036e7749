// Descriptor table, layout registers and tone-map slots, with their locks and APB port.
module czf_regs_tables
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access, each select high in the first access cycle only
    input  logic                  sel_layout,
    input  logic                  sel_desc,
    input  logic                  sel_tmap,
    input  logic                  access,          // transfer still in its access phase
    input  logic                  write,
    input  logic [          15:2] addr,
    input  logic [APB_DATA_W-1:0] wdata,
    input  logic [   NLAYOUT-1:0] layout_lock,
    input  logic [     NSLOT-1:0] slot_lock,
    output logic                  locked,
    output logic                  bad_entry,
    output logic                  table_read,      // read that waits for RAM data
    output logic                  read_busy,
    output logic                  read_valid,      // table_rdata holds the read's entry
    output logic [APB_DATA_W-1:0] layout_rdata,
    output logic [APB_DATA_W-1:0] table_rdata,
    output logic [   NLAYOUT-1:0] layout_overlong, // field widths add up to more than a group

    czf_desc_if.regs desc,
    czf_tmap_if.regs tmap
);

  localparam int ENTRY_W = $bits(desc_entry_t);
  localparam int DESC_WORDS = NLAYOUT * NFIELD / 2;
  localparam int DESC_ADDR_W = $clog2(DESC_WORDS);
  localparam int TMAP_ENTRY_W = $bits(tmap_entry_t);
  localparam logic [DESC_ROW_W-1:0] PHI_ROW_MAX = DESC_ROW_W'(PHI_MAX_ROW);
  localparam int WIDTH_CODE_W = 4;  // width - 1 of an entry
  localparam int LAYOUT_BITS_W = 12;  // field bits of a layout, 128 fields of up to 16 bits
  localparam int PARTS = 16;  // partial sums of the first stage
  localparam int PART_FIELDS = NFIELD / PARTS;
  localparam int PART_W = 8;

  // ADDRESS FIELDS
  // The second descriptor window holds entries 64 to 127, so its window bit sits above the pair
  // inside the layout.
  if (DESC_WINDOW_HI_BASE - DESC_WINDOW_BASE != 18'h400 || DESC_ADDR_W != LAYOUT_W + FIELD_W - 1 ||
      PSI_MAX_ROW != 2 ** DESC_ROW_W - 1)
  begin : g_desc_windows
    $error("descriptor windows and entry checks are built for 32 pairs a window and 4-bit rows");
  end

  logic [   LAYOUT_W-1:0] reg_layout;
  logic                   reg_group_bits;
  logic [   LAYOUT_W-1:0] desc_layout;
  logic [DESC_ADDR_W-1:0] desc_word;
  logic [     SLOT_W-1:0] tmap_slot;
  logic [     TONE_W-1:0] tmap_tone;

  assign reg_layout     = addr[5:3];
  assign reg_group_bits = addr[2];
  assign desc_word      = {addr[9:7], addr[10], addr[6:2]};
  assign desc_layout    = desc_word[DESC_ADDR_W-1-:LAYOUT_W];
  assign tmap_slot      = addr[15:14];
  assign tmap_tone      = addr[TONE_W+1:2];

  // ENTRY VALIDATION
  // Reserved bits are stored as written and not checked. A psi row may be any 4-bit row above its
  // column, so its upper bound needs no compare.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic entry_valid(input desc_entry_t entry);
    logic [DESC_ROW_W-1:0] row;
    logic [DESC_ROW_W-1:0] col;
    row = {entry.row_high, entry.row_low};
    col = DESC_ROW_W'(entry.col);
    unique case (entry.kind)
      FIELD_PHI: begin
        return (col <= row) && (row <= PHI_ROW_MAX) && (entry.width_m1 < 4'(PHI_MAX_WIDTH));
      end
      FIELD_PSI: return (col < row) && (entry.width_m1 < 4'(PSI_MAX_WIDTH));
      FIELD_SKIP: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ACCESS CHECKS
  // The selects are high in the first access cycle only, so a lock is judged once per transfer.
  always_comb begin
    locked = 1'b0;
    if (sel_tmap) locked = slot_lock[tmap_slot];
    if (sel_desc && write) locked = layout_lock[desc_layout];
    if (sel_layout && write) locked = layout_lock[reg_layout];
  end

  assign bad_entry = sel_desc && write && !locked && !(entry_valid(
      desc_entry_t'(wdata[ENTRY_W-1:0])
  ) && entry_valid(
      desc_entry_t'(wdata[2*ENTRY_W-1:ENTRY_W])
  ));

  assign table_read = (sel_desc || sel_tmap) && !write && !locked;

  // LAYOUT REGISTERS
  layout_cfg_t [NLAYOUT-1:0] layout_cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layout_cfg <= '0;
    end else if (sel_layout && write && !locked) begin
      if (reg_group_bits) begin
        layout_cfg[reg_layout].group_bits <= wdata[10:0];
        layout_cfg[reg_layout].snr_pos    <= wdata[25:16];
        layout_cfg[reg_layout].snr_mode   <= snr_mode_e'(wdata[29:28]);
      end else begin
        layout_cfg[reg_layout].num_fields  <= wdata[FIELD_W:0];
        layout_cfg[reg_layout].header_bits <= wdata[26:16];
      end
    end
  end

  assign desc.layout_cfg = layout_cfg;

  // DESCRIPTOR TABLE
  // Two copies take every write. czf_unpack reads one at its fixed latency and APB reads the
  // other, because a job whose layouts fill the group period leaves the first no free cycle.
  logic                   desc_issue;
  logic                   desc_read;
  logic [DESC_ADDR_W-1:0] desc_raddr;
  logic [ APB_DATA_W-1:0] desc_rdata;
  logic                   apb_desc_read;
  logic [DESC_ADDR_W-1:0] apb_desc_raddr;
  logic [ APB_DATA_W-1:0] apb_desc_rdata;
  logic                   desc_write;
  logic [DESC_ADDR_W-1:0] desc_waddr;
  logic [ APB_DATA_W-1:0] desc_wdata;

  assign desc_issue = table_read && sel_desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_read     <= 1'b0;
      apb_desc_read <= 1'b0;
      desc_write    <= 1'b0;
    end else begin
      desc_read     <= desc.rd_en;
      apb_desc_read <= desc_issue;
      desc_write    <= sel_desc && write && !locked && !bad_entry;
    end
  end

  always_ff @(posedge clk) begin
    desc_raddr     <= {desc.rd_layout, desc.rd_pair};
    apb_desc_raddr <= desc_word;
    desc_waddr     <= desc_word;
    desc_wdata     <= wdata;
  end

  // The descriptor table outlives a reset, so rst_n is left open on both copies.
  czf_ram_1r1w #(
      .DEPTH(DESC_WORDS),
      .WIDTH(APB_DATA_W)
  ) u_desc_ram (
      .clk  (clk),
      .re   (desc_read),
      .raddr(desc_raddr),
      .rdata(desc_rdata),
      .we   (desc_write),
      .waddr(desc_waddr),
      .wdata(desc_wdata)
  );

  czf_ram_1r1w #(
      .DEPTH(DESC_WORDS),
      .WIDTH(APB_DATA_W)
  ) u_desc_apb_ram (
      .clk  (clk),
      .re   (apb_desc_read),
      .raddr(apb_desc_raddr),
      .rdata(apb_desc_rdata),
      .we   (desc_write),
      .waddr(desc_waddr),
      .wdata(desc_wdata)
  );

  // FIELD BITS OF EACH LAYOUT
  // The entry widths are also kept in registers, so a layout's field bits can be summed over all
  // its entries at once. A write sets off a sum of its layout, which is stored four cycles after
  // the access. A doorbell comes two cycles after the access at the earliest and the dispatch check
  // reads the flag at least three cycles later, and the layout stays locked from the doorbell, so
  // the check always sees the settled sum.
  desc_entry_t [1:0] write_entry;
  logic [NLAYOUT-1:0][NFIELD-1:0][WIDTH_CODE_W-1:0] field_width_m1;

  assign write_entry[0] = desc_entry_t'(desc_wdata[ENTRY_W-1:0]);
  assign write_entry[1] = desc_entry_t'(desc_wdata[2*ENTRY_W-1:ENTRY_W]);

  logic [LAYOUT_W-1:0] write_layout;
  logic [ FIELD_W-2:0] write_pair;

  assign write_layout = desc_waddr[DESC_ADDR_W-1-:LAYOUT_W];
  assign write_pair   = desc_waddr[FIELD_W-2:0];

  always_ff @(posedge clk) begin
    if (desc_write) begin
      field_width_m1[write_layout][{write_pair, 1'b0}] <= write_entry[0].width_m1;
      field_width_m1[write_layout][{write_pair, 1'b1}] <= write_entry[1].width_m1;
    end
  end

  logic                                   changed;
  logic [LAYOUT_W-1:0]                    changed_layout;
  logic                                   sum_valid;
  logic [LAYOUT_W-1:0]                    sum_layout;
  logic                                   part_valid;
  logic [LAYOUT_W-1:0]                    part_layout;
  logic [   PARTS-1:0][       PART_W-1:0] part_next;
  logic [   PARTS-1:0][       PART_W-1:0] part_sum;
  logic [ NLAYOUT-1:0][LAYOUT_BITS_W-1:0] field_bits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      changed    <= 1'b0;
      sum_valid  <= 1'b0;
      part_valid <= 1'b0;
    end else begin
      changed <= (sel_desc && write && !locked && !bad_entry) ||
          (sel_layout && write && !locked && !reg_group_bits);
      sum_valid <= changed;
      part_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    changed_layout <= sel_desc ? desc_layout : reg_layout;
    sum_layout     <= changed_layout;
    part_layout    <= sum_layout;
  end

  if (PART_FIELDS != 8) begin : g_part_size
    $error("the partial sums are built for eight fields each");
  end

  // Stage 1, widths of the fields below the count, in sixteen partial sums
  logic [NFIELD-1:0][PART_W-1:0] field_term;

  always_comb begin
    for (int e = 0; e < NFIELD; e++) begin
      field_term[e] = ((FIELD_W + 1)'(e) < layout_cfg[sum_layout].num_fields) ?
          PART_W'(field_width_m1[sum_layout][e]) + 1'b1 : '0;
    end
    for (int p = 0; p < PARTS; p++) begin
      part_next[p] = ((field_term[PART_FIELDS*p] + field_term[PART_FIELDS*p+1]) +
                      (field_term[PART_FIELDS*p+2] + field_term[PART_FIELDS*p+3])) +
          ((field_term[PART_FIELDS*p+4] + field_term[PART_FIELDS*p+5]) +
           (field_term[PART_FIELDS*p+6] + field_term[PART_FIELDS*p+7]));
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) part_sum <= part_next;
  end

  // Stage 2, total of the layout
  logic [PARTS/2-1:0][LAYOUT_BITS_W-1:0] pair_sum;
  logic [PARTS/4-1:0][LAYOUT_BITS_W-1:0] quad_sum;

  always_comb begin
    for (int p = 0; p < PARTS / 2; p++) begin
      pair_sum[p] = LAYOUT_BITS_W'(part_sum[2*p]) + LAYOUT_BITS_W'(part_sum[2*p+1]);
    end
    for (int q = 0; q < PARTS / 4; q++) quad_sum[q] = pair_sum[2*q] + pair_sum[2*q+1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      field_bits <= '0;
    end else if (part_valid) begin
      field_bits[part_layout] <= (quad_sum[0] + quad_sum[1]) + (quad_sum[2] + quad_sum[3]);
    end
  end

  if (PARTS != 16) begin : g_part_count
    $error("the total is built for sixteen partial sums");
  end

  always_comb begin
    for (int l = 0; l < NLAYOUT; l++) begin
      layout_overlong[l] = field_bits[l] > LAYOUT_BITS_W'(layout_cfg[l].group_bits);
    end
  end

  // The request register and the RAM make the two cycles of the read latency.
  if (desc.DESC_LAT != 2) begin : g_desc_latency
    $error("descriptor read path is built for a latency of 2");
  end

  assign desc.rd_data[0] = desc_rdata[ENTRY_W-1:0];
  assign desc.rd_data[1] = desc_rdata[2*ENTRY_W-1:ENTRY_W];

  // TONE-MAP SLOTS
  // APB takes a slot port only when the slot is unlocked, and an unlocked slot is never read for a
  // tone that is used, so the APB request wins the port without harm.
  logic                                tmap_apb;
  logic [ NSLOT-1:0]                   slot_en;
  logic [ NSLOT-1:0]                   slot_we;
  logic [ NSLOT-1:0][      TONE_W-1:0] slot_addr;
  logic [ NSLOT-1:0][TMAP_ENTRY_W-1:0] slot_wdata;
  logic [ NSLOT-1:0][TMAP_ENTRY_W-1:0] slot_rdata;
  logic [SLOT_W-1:0]                   seq_slot_request;
  logic [SLOT_W-1:0]                   seq_slot_data;

  assign tmap_apb = sel_tmap && !locked;

  // Entry fields from PWDATA, reserved bits dropped
  tmap_entry_t tmap_write_entry;

  assign tmap_write_entry.group    = wdata[TMAP_GROUP_LSB+:GROUP_W];
  assign tmap_write_entry.occupied = wdata[TMAP_OCCUPIED_BIT];
  assign tmap_write_entry.alpha    = wdata[TMAP_ALPHA_LSB+:ALPHA_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_en <= '0;
      slot_we <= '0;
    end else begin
      for (int s = 0; s < NSLOT; s++) begin
        if (tmap_apb && (tmap_slot == SLOT_W'(s))) begin
          slot_en[s] <= 1'b1;
          slot_we[s] <= write;
        end else begin
          slot_en[s] <= tmap.rd_en && (tmap.rd_slot == SLOT_W'(s));
          slot_we[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NSLOT; s++) begin
      if (tmap_apb && (tmap_slot == SLOT_W'(s))) slot_addr[s] <= tmap_tone;
      else slot_addr[s] <= tmap.rd_tone;
      slot_wdata[s] <= tmap_write_entry;
    end
    seq_slot_request <= tmap.rd_slot;
    seq_slot_data    <= seq_slot_request;
  end

  for (genvar s = 0; s < NSLOT; s++) begin : g_slot
    czf_ram_1p #(
        .DEPTH(NTONE),
        .WIDTH(TMAP_ENTRY_W)
    ) u_tmap_ram (
        .clk  (clk),
        .en   (slot_en[s]),
        .we   (slot_we[s]),
        .addr (slot_addr[s]),
        .wdata(slot_wdata[s]),
        .rdata(slot_rdata[s])
    );
  end

  if (tmap.TMAP_LAT != 2) begin : g_tmap_latency
    $error("tone-map read path is built for a latency of 2");
  end

  assign tmap.rd_data = tmap_entry_t'(slot_rdata[seq_slot_data]);

  // LAYOUT REGISTER READ
  always_comb begin
    layout_rdata = '0;
    if (reg_group_bits) begin
      layout_rdata[10:0]  = layout_cfg[reg_layout].group_bits;
      layout_rdata[25:16] = layout_cfg[reg_layout].snr_pos;
      layout_rdata[29:28] = layout_cfg[reg_layout].snr_mode;
    end else begin
      layout_rdata[FIELD_W:0] = layout_cfg[reg_layout].num_fields;
      layout_rdata[26:16]     = layout_cfg[reg_layout].header_bits;
    end
  end

  // APB TABLE READS
  // The request is registered in the first access cycle, the RAM is read in the next, and its
  // data are valid in the third. A transfer that leaves its access phase ends the read, so a
  // requester that drops PSEL early finds no read in flight at its next transfer.
  logic              read_issued;
  logic              read_done;
  logic              read_desc;
  logic [SLOT_W-1:0] read_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_issued <= 1'b0;
      read_done   <= 1'b0;
    end else begin
      read_issued <= table_read;
      read_done   <= read_issued && access;
    end
  end

  always_ff @(posedge clk) begin
    if (table_read) begin
      read_desc <= sel_desc;
      read_slot <= tmap_slot;
    end
  end

  assign read_busy  = read_issued || read_done;
  assign read_valid = read_done && access;

  tmap_entry_t tmap_read_entry;

  assign tmap_read_entry = tmap_entry_t'(slot_rdata[read_slot]);

  always_comb begin
    table_rdata = '0;
    if (read_desc) begin
      table_rdata = apb_desc_rdata;
    end else begin
      table_rdata[TMAP_GROUP_LSB+:GROUP_W] = tmap_read_entry.group;
      table_rdata[TMAP_OCCUPIED_BIT]       = tmap_read_entry.occupied;
      table_rdata[TMAP_ALPHA_LSB+:ALPHA_W] = tmap_read_entry.alpha;
    end
  end

endmodule
