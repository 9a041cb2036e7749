// Binds the access checks into every RAM wrapper.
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
