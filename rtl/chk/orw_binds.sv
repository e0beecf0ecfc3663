bind orw_ram_sp orw_ram_sp_chk #(
    .Depth(Depth)
) u_orw_ram_sp_chk (
    .clk     (clk),
    .ram_ce  (ram_ce),
    .ram_we  (ram_we),
    .ram_addr(ram_addr)
);
