module orw_top
  import orw_pkg::*;
#(
    parameter bit HalfRate = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // instruction fetch, one axi4 read manager per partition
    output logic [NumPartitions-1:0]                    icache_arvalid,
    input  logic [NumPartitions-1:0]                    icache_arready,
    output logic [NumPartitions-1:0][   AxiIdWidth-1:0] icache_arid,
    output logic [NumPartitions-1:0][    AddrWidth-1:0] icache_araddr,
    output logic [NumPartitions-1:0][  AxiLenWidth-1:0] icache_arlen,
    output logic [NumPartitions-1:0][ AxiSizeWidth-1:0] icache_arsize,
    output logic [NumPartitions-1:0][AxiBurstWidth-1:0] icache_arburst,
    input  logic [NumPartitions-1:0]                    icache_rvalid,
    output logic [NumPartitions-1:0]                    icache_rready,
    input  logic [NumPartitions-1:0][   AxiIdWidth-1:0] icache_rid,
    input  logic [NumPartitions-1:0][ AxiDataWidth-1:0] icache_rdata,
    input  logic [NumPartitions-1:0][ AxiRespWidth-1:0] icache_rresp,
    input  logic [NumPartitions-1:0]                    icache_rlast,

    // cta dispatcher
    input  logic                      launch_valid,
    output logic                      launch_ready,
    input  launch_t                   launch,
    output logic                      exit_valid,
    input  logic                      exit_ready,
    output exit_t                     exit,
    output logic    [   NumWarps-1:0] warp_free,
    output logic    [NumBarriers-1:0] barrier_free,

    // partition-owned execution ports
    output logic      [NumPartitions-1:0] alu_dispatch_valid,
    input  logic      [NumPartitions-1:0] alu_dispatch_ready,
    output dispatch_t [NumPartitions-1:0] alu_dispatch,
    output logic      [NumPartitions-1:0] fma_dispatch_valid,
    input  logic      [NumPartitions-1:0] fma_dispatch_ready,
    output dispatch_t [NumPartitions-1:0] fma_dispatch,
    input  logic      [NumPartitions-1:0] alu_result_valid,
    output logic      [NumPartitions-1:0] alu_result_ready,
    input  result_t   [NumPartitions-1:0] alu_result,
    input  logic      [NumPartitions-1:0] fma_result_valid,
    output logic      [NumPartitions-1:0] fma_result_ready,
    input  result_t   [NumPartitions-1:0] fma_result,

    // shared execution ports
    output logic      sfu_dispatch_valid,
    input  logic      sfu_dispatch_ready,
    output dispatch_t sfu_dispatch,
    output logic      lsu_dispatch_valid,
    input  logic      lsu_dispatch_ready,
    output dispatch_t lsu_dispatch,
    output logic      media_dispatch_valid,
    input  logic      media_dispatch_ready,
    output dispatch_t media_dispatch,
    input  logic      sfu_result_valid,
    output logic      sfu_result_ready,
    input  result_t   sfu_result,
    input  logic      lsu_result_valid,
    output logic      lsu_result_ready,
    input  result_t   lsu_result,
    input  logic      media_result_valid,
    output logic      media_result_ready,
    input  result_t   media_result,

    // end of a warp's accesses at the load-store unit
    output logic     [NumPartitions-1:0] lsu_warp_done_valid,
    output warp_id_t [NumPartitions-1:0] lsu_warp_done,

    // apb4 completer
    input  logic                      apb_psel,
    input  logic                      apb_penable,
    input  logic                      apb_pwrite,
    input  logic [  ApbAddrWidth-1:0] apb_paddr,
    input  logic [  ApbDataWidth-1:0] apb_pwdata,
    input  logic [ApbDataWidth/8-1:0] apb_pstrb,
    input  logic [               2:0] apb_pprot,
    output logic [  ApbDataWidth-1:0] apb_prdata,
    output logic                      apb_pready,
    output logic                      apb_pslverr,

    // trace
    output logic          [NumPartitions-1:0] trace_issue_valid,
    output trace_issue_t  [NumPartitions-1:0] trace_issue,
    output logic          [NumPartitions-1:0] trace_stall_valid,
    output stall_reason_e [NumPartitions-1:0] trace_stall,
    output logic          [NumPartitions-1:0] trace_retire_valid,
    output trace_retire_t [NumPartitions-1:0] trace_retire,

    output logic irq
);

  ctrl_t ctrl;

  // warp control
  logic warpctl_launch_valid;
  launch_t warpctl_launch;
  logic [YieldQuantumWidth-1:0] warpctl_launch_quantum;
  warp_info_t [NumWarps-1:0] warp_info;
  logic [NumWarps-1:0] warpctl_part_ended;
  logic [NumWarps-1:0] warpctl_simt_bar_release;
  logic [NumWarps-1:0] warpctl_simt_bar_timeout;
  logic warpctl_trap_error_valid;
  error_record_t warpctl_trap_error;
  logic [NumWarps-1:0] warpctl_trap_resident;
  logic [NumWarps-1:0] warpctl_trap_bar_wait;
  logic [NumWarps-1:0] warpctl_trap_draining;

  // traps
  logic [NumWarps-1:0] trap_warp_kill;
  cause_e [NumWarps-1:0] trap_warpctl_cause;
  logic [NumWarps-1:0] trap_sb_watchdog;
  logic [NumWarps-1:0] warp_kill;

  // partitions
  logic [NumPartitions-1:0] simt_warpctl_bar_arrive_valid;
  warp_id_t [NumPartitions-1:0] simt_warpctl_bar_arrive_warp;
  logic [NumPartitions-1:0] simt_warpctl_exit_valid;
  warp_id_t [NumPartitions-1:0] simt_warpctl_exit_warp;
  logic [NumWarps-1:0] part_warpctl_drained;
  logic [NumPartitions-1:0] sb_trap_event_valid;
  trap_event_t [NumPartitions-1:0] sb_trap_event;
  logic [NumWarps-1:0] part_trap_issued;
  part_events_t [NumPartitions-1:0] part_events;

  // shared ports
  logic [NumPartitions-1:0][NumSharedPorts-1:0] collect_arb_req_valid;
  dispatch_t [NumPartitions-1:0][NumSharedPorts-1:0] collect_arb_req;
  logic [NumPartitions-1:0][NumSharedPorts-1:0] arb_collect_grant;
  logic [NumPartitions-1:0][NumSharedPorts-1:0] arb_collect_hold;
  logic [NumPartitions-1:0] arb_sched_sfu_credit_turn;
  logic [NumPartitions-1:0][NumSharedPorts-1:0] collect_arb_credit_return;
  logic [NumPartitions-1:0] sched_arb_sfu_take;
  logic [NumPartitions-1:0] sched_arb_sfu_cancel;
  logic [NumPartitions-1:0][NumSharedPorts-1:0] arb_sched_grant;
  logic arb_event_wait;

  // shared results, steered by tag partition
  logic [NumPartitions-1:0] sfu_result_part_ready;
  logic [NumPartitions-1:0] lsu_result_part_ready;
  logic [NumPartitions-1:0] media_result_part_ready;

  // a shared result is taken only when both partitions have room, so ready never depends on the tag
  assign sfu_result_ready = &sfu_result_part_ready;
  assign lsu_result_ready = &lsu_result_part_ready;
  assign media_result_ready = &media_result_part_ready;

  // an exited warp is stopped like a trapped one, except in the scoreboard, whose older entries must complete
  assign warp_kill = trap_warp_kill | warpctl_part_ended;

  for (genvar p = 0; p < NumPartitions; p++) begin : g_partition
    localparam int First = p * WarpsPerPartition;

    orw_partition #(
        .HalfRate(HalfRate),
        .PartitionId(1'(p))
    ) u_partition (
        .clk(clk),
        .rst_n(rst_n),
        .ctrl(ctrl),
        .icache_arvalid(icache_arvalid[p]),
        .icache_arready(icache_arready[p]),
        .icache_arid(icache_arid[p]),
        .icache_araddr(icache_araddr[p]),
        .icache_arlen(icache_arlen[p]),
        .icache_arsize(icache_arsize[p]),
        .icache_arburst(icache_arburst[p]),
        .icache_rvalid(icache_rvalid[p]),
        .icache_rready(icache_rready[p]),
        .icache_rid(icache_rid[p]),
        .icache_rdata(icache_rdata[p]),
        .icache_rresp(icache_rresp[p]),
        .icache_rlast(icache_rlast[p]),
        .launch_valid(warpctl_launch_valid),
        .launch(warpctl_launch),
        .launch_yield_quantum(warpctl_launch_quantum),
        .warp_info(warp_info[First+:WarpsPerPartition]),
        .warp_kill(warp_kill[First+:WarpsPerPartition]),
        .warp_trapped(trap_warp_kill[First+:WarpsPerPartition]),
        .alu_dispatch_valid(alu_dispatch_valid[p]),
        .alu_dispatch_ready(alu_dispatch_ready[p]),
        .alu_dispatch(alu_dispatch[p]),
        .fma_dispatch_valid(fma_dispatch_valid[p]),
        .fma_dispatch_ready(fma_dispatch_ready[p]),
        .fma_dispatch(fma_dispatch[p]),
        .alu_result_valid(alu_result_valid[p]),
        .alu_result_ready(alu_result_ready[p]),
        .alu_result(alu_result[p]),
        .fma_result_valid(fma_result_valid[p]),
        .fma_result_ready(fma_result_ready[p]),
        .fma_result(fma_result[p]),
        .sfu_result_valid             (sfu_result_valid && sfu_result_ready && sfu_result.tag.partition == 1'(p)),
        .sfu_result_ready(sfu_result_part_ready[p]),
        .sfu_result(sfu_result),
        .media_result_valid           (media_result_valid && media_result_ready && media_result.tag.partition == 1'(p)),
        .media_result_ready(media_result_part_ready[p]),
        .media_result(media_result),
        .lsu_result_valid             (lsu_result_valid && lsu_result_ready && lsu_result.tag.partition == 1'(p)),
        .lsu_result_ready(lsu_result_part_ready[p]),
        .lsu_result(lsu_result),
        .collect_arb_req_valid(collect_arb_req_valid[p]),
        .collect_arb_req(collect_arb_req[p]),
        .arb_collect_grant(arb_collect_grant[p]),
        .arb_collect_hold(arb_collect_hold[p]),
        .arb_sched_sfu_credit_turn(arb_sched_sfu_credit_turn[p]),
        .collect_arb_credit_return(collect_arb_credit_return[p]),
        .sched_arb_sfu_take(sched_arb_sfu_take[p]),
        .sched_arb_sfu_cancel(sched_arb_sfu_cancel[p]),
        .arb_sched_grant(arb_sched_grant[p]),
        .simt_warpctl_bar_arrive_valid(simt_warpctl_bar_arrive_valid[p]),
        .simt_warpctl_bar_arrive_warp(simt_warpctl_bar_arrive_warp[p]),
        .simt_warpctl_exit_valid(simt_warpctl_exit_valid[p]),
        .simt_warpctl_exit_warp(simt_warpctl_exit_warp[p]),
        .warpctl_simt_bar_release(warpctl_simt_bar_release[First+:WarpsPerPartition]),
        .warpctl_simt_bar_timeout(warpctl_simt_bar_timeout[First+:WarpsPerPartition]),
        .part_warpctl_drained(part_warpctl_drained[First+:WarpsPerPartition]),
        .sb_trap_event_valid(sb_trap_event_valid[p]),
        .sb_trap_event(sb_trap_event[p]),
        .trap_sb_watchdog(trap_sb_watchdog[First+:WarpsPerPartition]),
        .part_trap_issued(part_trap_issued[First+:WarpsPerPartition]),
        .part_events(part_events[p]),
        .trace_issue_valid(trace_issue_valid[p]),
        .trace_issue(trace_issue[p]),
        .trace_stall_valid(trace_stall_valid[p]),
        .trace_stall(trace_stall[p]),
        .trace_retire_valid(trace_retire_valid[p]),
        .trace_retire(trace_retire[p])
    );
  end

  orw_port_arb #(
      .HalfRate(HalfRate)
  ) u_port_arb (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .collect_arb_req_valid    (collect_arb_req_valid),
      .collect_arb_req          (collect_arb_req),
      .sfu_dispatch_valid       (sfu_dispatch_valid),
      .sfu_dispatch_ready       (sfu_dispatch_ready),
      .sfu_dispatch             (sfu_dispatch),
      .lsu_dispatch_valid       (lsu_dispatch_valid),
      .lsu_dispatch_ready       (lsu_dispatch_ready),
      .lsu_dispatch             (lsu_dispatch),
      .media_dispatch_valid     (media_dispatch_valid),
      .media_dispatch_ready     (media_dispatch_ready),
      .media_dispatch           (media_dispatch),
      .arb_collect_grant        (arb_collect_grant),
      .arb_collect_hold         (arb_collect_hold),
      .collect_arb_credit_return(collect_arb_credit_return),
      .sched_arb_sfu_issue      (sched_arb_sfu_take),
      .sched_arb_sfu_cancel     (sched_arb_sfu_cancel),
      .arb_sched_grant          (arb_sched_grant),
      .arb_sched_sfu_credit_turn(arb_sched_sfu_credit_turn),
      .arb_event_wait           (arb_event_wait)
  );

  orw_warpctl u_warpctl (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .ctrl                         (ctrl),
      .launch_valid                 (launch_valid),
      .launch_ready                 (launch_ready),
      .launch                       (launch),
      .exit_valid                   (exit_valid),
      .exit_ready                   (exit_ready),
      .exit                         (exit),
      .warp_free                    (warp_free),
      .barrier_free                 (barrier_free),
      .lsu_warp_done_valid          (lsu_warp_done_valid),
      .lsu_warp_done                (lsu_warp_done),
      .warpctl_launch_valid         (warpctl_launch_valid),
      .warpctl_launch               (warpctl_launch),
      .warpctl_launch_quantum       (warpctl_launch_quantum),
      .warp_info                    (warp_info),
      .warpctl_part_ended           (warpctl_part_ended),
      .simt_warpctl_bar_arrive_valid(simt_warpctl_bar_arrive_valid),
      .simt_warpctl_bar_arrive_warp (simt_warpctl_bar_arrive_warp),
      .simt_warpctl_exit_valid      (simt_warpctl_exit_valid),
      .simt_warpctl_exit_warp       (simt_warpctl_exit_warp),
      .part_warpctl_drained         (part_warpctl_drained),
      .warpctl_simt_bar_release     (warpctl_simt_bar_release),
      .warpctl_simt_bar_timeout     (warpctl_simt_bar_timeout),
      .trap_warpctl_kill            (trap_warp_kill),
      .trap_warpctl_cause           (trap_warpctl_cause),
      .warpctl_trap_error_valid     (warpctl_trap_error_valid),
      .warpctl_trap_error           (warpctl_trap_error),
      .warpctl_trap_resident        (warpctl_trap_resident),
      .warpctl_trap_bar_wait        (warpctl_trap_bar_wait),
      .warpctl_trap_draining        (warpctl_trap_draining)
  );

  orw_trap #(
      .HalfRate(HalfRate)
  ) u_trap (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (apb_pprot),
      .apb_prdata              (apb_prdata),
      .apb_pready              (apb_pready),
      .apb_pslverr             (apb_pslverr),
      .irq                     (irq),
      .ctrl                    (ctrl),
      .sb_trap_event_valid     (sb_trap_event_valid),
      .sb_trap_event           (sb_trap_event),
      .warpctl_trap_error_valid(warpctl_trap_error_valid),
      .warpctl_trap_error      (warpctl_trap_error),
      .warp_info               (warp_info),
      .warpctl_trap_resident   (warpctl_trap_resident),
      .warpctl_trap_bar_wait   (warpctl_trap_bar_wait),
      .warpctl_trap_draining   (warpctl_trap_draining),
      .part_trap_issued        (part_trap_issued),
      .part_events             (part_events),
      .arb_event_wait          (arb_event_wait),
      .trap_warp_kill          (trap_warp_kill),
      .trap_warpctl_cause      (trap_warpctl_cause),
      .trap_sb_watchdog        (trap_sb_watchdog)
  );

endmodule
