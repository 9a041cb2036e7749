// Binds the access checks into every RAM wrapper, and the start flags into every unit that holds one.
bind czf_ram_1p czf_ram_1p_check #(
    .DEPTH(DEPTH)
) u_check (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind czf_ram_1r1w czf_ram_1r1w_check #(
    .DEPTH(DEPTH)
) u_check (
    .clk  (clk),
    .re   (re),
    .raddr(raddr),
    .we   (we),
    .waddr(waddr)
);

// RAM HOLDERS
// Only judge is read, by the access checks below each holder.
/* verilator lint_off PINCONNECTEMPTY */
bind czf_regs_tables czf_check_reset u_ram_start (
    .clk    (clk),
    .rst_n  (rst_n),
    .started(),
    .judge  (),
    .settled()
);

bind czf_rdma czf_check_reset u_ram_start (
    .clk    (clk),
    .rst_n  (rst_n),
    .started(),
    .judge  (),
    .settled()
);

bind czf_givens_pe czf_check_reset u_ram_start (
    .clk    (clk),
    .rst_n  (rst_n),
    .started(),
    .judge  (),
    .settled()
);

bind czf_givens_collect czf_check_reset u_ram_start (
    .clk    (clk),
    .rst_n  (rst_n),
    .started(),
    .judge  (),
    .settled()
);

bind czf_gram czf_check_reset u_ram_start (
    .clk    (clk),
    .rst_n  (rst_n),
    .started(),
    .judge  (),
    .settled()
);

bind czf_sel czf_check_reset u_ram_start (
    .clk    (clk),
    .rst_n  (rst_n),
    .started(),
    .judge  (),
    .settled()
);

bind czf_gj_load czf_check_reset u_ram_start (
    .clk    (clk),
    .rst_n  (rst_n),
    .started(),
    .judge  (),
    .settled()
);

bind czf_gj_array czf_check_reset u_ram_start (
    .clk    (clk),
    .rst_n  (rst_n),
    .started(),
    .judge  (),
    .settled()
);

bind czf_gj_drain czf_check_reset u_ram_start (
    .clk    (clk),
    .rst_n  (rst_n),
    .started(),
    .judge  (),
    .settled()
);

bind czf_wprod_store czf_check_reset u_ram_start (
    .clk    (clk),
    .rst_n  (rst_n),
    .started(),
    .judge  (),
    .settled()
);

bind czf_wprod_transpose czf_check_reset u_ram_start (
    .clk    (clk),
    .rst_n  (rst_n),
    .started(),
    .judge  (),
    .settled()
);

bind czf_wprod_wrows czf_check_reset u_ram_start (
    .clk    (clk),
    .rst_n  (rst_n),
    .started(),
    .judge  (),
    .settled()
);

bind czf_wprod_out czf_check_reset u_ram_start (
    .clk    (clk),
    .rst_n  (rst_n),
    .started(),
    .judge  (),
    .settled()
);

bind czf_wmem czf_check_reset u_ram_start (
    .clk    (clk),
    .rst_n  (rst_n),
    .started(),
    .judge  (),
    .settled()
);
/* verilator lint_on PINCONNECTEMPTY */
