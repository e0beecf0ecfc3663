bind orw_ram_sp orw_ram_sp_chk #(
    .Depth(Depth)
) u_orw_ram_sp_chk (
    .clk     (clk),
    .ram_ce  (ram_ce),
    .ram_we  (ram_we),
    .ram_addr(ram_addr)
);

bind orw_top orw_port_arb_chk #(
    .HalfRate(HalfRate)
) u_orw_port_arb_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .collect_arb_req_valid    (collect_arb_req_valid),
    .collect_arb_req          (collect_arb_req),
    .arb_collect_grant        (arb_collect_grant),
    .arb_collect_hold         (arb_collect_hold),
    .sfu_dispatch_valid       (sfu_dispatch_valid),
    .sfu_dispatch_ready       (sfu_dispatch_ready),
    .sfu_dispatch             (sfu_dispatch),
    .lsu_dispatch_valid       (lsu_dispatch_valid),
    .lsu_dispatch_ready       (lsu_dispatch_ready),
    .lsu_dispatch             (lsu_dispatch),
    .media_dispatch_valid     (media_dispatch_valid),
    .media_dispatch_ready     (media_dispatch_ready),
    .media_dispatch           (media_dispatch),
    .collect_arb_credit_return(collect_arb_credit_return),
    .sched_arb_sfu_issue      (sched_arb_sfu_take),
    .arb_sched_sfu_credit_turn(arb_sched_sfu_credit_turn),
    .trace_issue_valid        (trace_issue_valid),
    .trace_issue              (trace_issue)
);

bind orw_top orw_lsu_order_chk #(
    .HalfRate(HalfRate)
) u_orw_lsu_order_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .trace_issue_valid   (trace_issue_valid),
    .trace_issue         (trace_issue),
    .trace_retire_valid  (trace_retire_valid),
    .trace_retire        (trace_retire),
    .arb_collect_grant   (arb_collect_grant),
    .collect_arb_req     (collect_arb_req),
    .exit_valid          (exit_valid),
    .exit_ready          (exit_ready),
    .exit_warp           (exit.warp),
    .warpctl_launch_valid(warpctl_launch_valid),
    .warpctl_launch_warp (warpctl_launch.warp),
    .lsu_warp_done_valid (lsu_warp_done_valid),
    .lsu_warp_done       (lsu_warp_done)
);
