// Cleat-ZFBF zero-forcing precoder: flat ports, reset distribution and unit wiring.
module czf_top
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pslverr,

    // AXI4 read master
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // Tone input
    input logic                   s_axis_tvalid,
    input logic [AXIS_DATA_W-1:0] s_axis_tdata,
    input logic [AXIS_USER_W-1:0] s_axis_tuser,
    input logic                   s_axis_tlast,

    // Tone output
    output logic                       m_axis_tvalid,
    output logic [AXIS_OUT_DATA_W-1:0] m_axis_tdata,
    output logic [    AXIS_USER_W-1:0] m_axis_tuser,
    output logic                       m_axis_tlast,

    // TX vector
    input  logic                txv_valid,
    input  logic                txv_bank,
    input  logic [         2:0] txv_nfft,
    input  logic [    NANT-1:0] txv_ant_mask,
    input  logic [COUNT8_W-1:0] txv_users,
    input  logic [ 3*NUSER-1:0] txv_user,
    input  logic [ 3*NUSER-1:0] txv_nss,
    output logic                txv_resp_valid,
    output logic                txv_resp_accept,
    output logic [         2:0] txv_resp_code,

    input  logic [TSF_W-1:0] tsf,
    output logic             irq
);

  // RESET DISTRIBUTION
  // One shared stage, then one stage a unit, so every unit leaves reset on the same cycle.
  typedef enum int {
    RST_REGS,
    RST_JOBCTL,
    RST_RDMA,
    RST_UNPACK,
    RST_GIVENS,
    RST_GRAM,
    RST_SEL,
    RST_GJ,
    RST_WPROD,
    RST_WMEM,
    RST_SEQ,
    RST_WINTERP,
    RST_TONE,
    RST_COUNT
  } reset_copy_e;

  logic                 rst_n_top;
  logic [RST_COUNT-1:0] rst_n_unit;

  always_ff @(posedge clk) begin
    rst_n_top  <= rst_n;
    rst_n_unit <= {RST_COUNT{rst_n_top}};
  end

  // PORT QUALIFIERS
  // A unit's output registers clear one cycle after its reset copy falls, so the handshake
  // outputs are also gated by that copy to accept nothing in the first cycle of reset.
  logic regs_pready;
  logic regs_pslverr;
  logic rdma_arvalid;
  logic rdma_rready;
  logic seq_txv_resp_valid;
  logic tone_tvalid;

  assign pready         = regs_pready & rst_n_unit[RST_REGS];
  assign pslverr        = regs_pslverr & rst_n_unit[RST_REGS];
  assign m_axi_arvalid  = rdma_arvalid & rst_n_unit[RST_RDMA];
  assign m_axi_rready   = rdma_rready & rst_n_unit[RST_RDMA];
  assign txv_resp_valid = seq_txv_resp_valid & rst_n_unit[RST_SEQ];
  assign m_axis_tvalid  = tone_tvalid & rst_n_unit[RST_TONE];

  // UNIT INTERFACES
  czf_jobq_if jobq ();
  czf_jobcfg_if jobcfg ();
  czf_rd_if rd ();
  czf_report_if report ();
  czf_desc_if desc ();
  czf_angle_if angle ();
  czf_vcol_if vcol ();
  czf_gmat_if gmat ();
  czf_hrow_if hrow ();
  czf_ginv_if ginv ();
  czf_snr_if snr_codes ();
  czf_lambda_if row_lambda ();
  czf_wwrite_if wwrite ();
  czf_bank_if bank ();
  czf_tmap_if tmap ();
  czf_seqctl_if seqctl ();
  czf_wread_if wread ();
  czf_wpair_if pair ();
  czf_tone_if tone ();
  czf_seltab_if seltab ();
  czf_sel_if sel_ctl ();

  // CONTROL
  czf_regs u_regs (
      .clk    (clk),
      .rst_n  (rst_n_unit[RST_REGS]),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (regs_pready),
      .prdata (prdata),
      .pslverr(regs_pslverr),
      .tsf    (tsf),
      .irq    (irq),
      .jobq   (jobq.regs),
      .desc   (desc.regs),
      .tmap   (tmap.regs),
      .seqctl (seqctl.regs),
      .seltab (seltab.regs)
  );

  czf_jobctl u_jobctl (
      .clk   (clk),
      .rst_n (rst_n_unit[RST_JOBCTL]),
      .tsf   (tsf),
      .jobq  (jobq.jobctl),
      .cfg   (jobcfg.ctl),
      .rd    (rd.jobctl),
      .bank  (bank.jobctl),
      .desc  (desc.mon),
      .wwrite(wwrite.mon),
      .tab   (seltab.jobctl),
      .sel   (sel_ctl.ctl)
  );

  // SOUNDING PATH
  czf_rdma u_rdma (
      .clk          (clk),
      .rst_n        (rst_n_unit[RST_RDMA]),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(rdma_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (rdma_rready),
      .cfg          (jobcfg.rdma),
      .rd           (rd.rdma),
      .report       (report.rdma)
  );

  czf_unpack u_unpack (
      .clk   (clk),
      .rst_n (rst_n_unit[RST_UNPACK]),
      .cfg   (jobcfg.unpack),
      .report(report.unpack),
      .desc  (desc.unpack),
      .angle (angle.unpack),
      .snr   (snr_codes.unpack)
  );

  czf_givens u_givens (
      .clk  (clk),
      .rst_n(rst_n_unit[RST_GIVENS]),
      .cfg  (jobcfg.givens),
      .angle(angle.givens),
      .vcol (vcol.givens)
  );

  czf_gram u_gram (
      .clk   (clk),
      .rst_n (rst_n_unit[RST_GRAM]),
      .cfg   (jobcfg.gram),
      .vcol  (vcol.gram),
      .gmat  (gmat.gram),
      .hrow  (hrow.gram),
      .snr   (snr_codes.gram),
      .lambda(row_lambda.gram),
      .wwrite(wwrite.mon)
  );

  czf_sel u_sel (
      .clk  (clk),
      .rst_n(rst_n_unit[RST_SEL]),
      .ctl  (sel_ctl.sel),
      .tab  (seltab.sel),
      .vcol (vcol.sel),
      .snr  (snr_codes.sel)
  );

  czf_gj u_gj (
      .clk  (clk),
      .rst_n(rst_n_unit[RST_GJ]),
      .cfg  (jobcfg.gj),
      .gmat (gmat.gj),
      .ginv (ginv.gj)
  );

  czf_wprod u_wprod (
      .clk   (clk),
      .rst_n (rst_n_unit[RST_WPROD]),
      .cfg   (jobcfg.wprod),
      .ginv  (ginv.wprod),
      .hrow  (hrow.wprod),
      .lambda(row_lambda.wprod),
      .wwrite(wwrite.wprod)
  );

  czf_wmem u_wmem (
      .clk   (clk),
      .rst_n (rst_n_unit[RST_WMEM]),
      .wwrite(wwrite.wmem),
      .wread (wread.wmem),
      .pair  (pair.wmem)
  );

  // TONE PATH
  czf_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n_unit[RST_SEQ]),
      .tsf            (tsf),
      .txv_valid      (txv_valid),
      .txv_bank       (txv_bank),
      .txv_nfft       (txv_nfft),
      .txv_ant_mask   (txv_ant_mask),
      .txv_users      (txv_users),
      .txv_user       (txv_user),
      .txv_nss        (txv_nss),
      .txv_resp_valid (seq_txv_resp_valid),
      .txv_resp_accept(txv_resp_accept),
      .txv_resp_code  (txv_resp_code),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tlast   (s_axis_tlast),
      .bank           (bank.seq),
      .tmap           (tmap.seq),
      .seqctl         (seqctl.seq),
      .wread          (wread.seq),
      .pair           (pair.seq),
      .tone           (tone.seq)
  );

  czf_winterp u_winterp (
      .clk  (clk),
      .rst_n(rst_n_unit[RST_WINTERP]),
      .pair (pair.winterp),
      .tone (tone.winterp)
  );

  czf_tone u_tone (
      .clk          (clk),
      .rst_n        (rst_n_unit[RST_TONE]),
      .tone         (tone.tone),
      .m_axis_tvalid(tone_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast)
  );

endmodule
