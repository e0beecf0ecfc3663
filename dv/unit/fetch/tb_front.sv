module tb_front;
  import orw_pkg::*;
  import orw_front_pkg::*;

  localparam int W = WarpsPerPartition;
  localparam bit Partition = 1'b1;
  localparam int MemWords = 8192;
  localparam logic [31:0] CodeBase = 32'h0000_0400;
  // the second word of a pair, so random runs also meet a pair cut by the limit
  localparam logic [31:0] CodeLimit = 32'h0000_F008;
  localparam int RandomCycles = 120000;
  localparam int HangCycles = 20000;
  localparam int RandomWaitBound = 4000;

  typedef enum int {
    WarpIdle,
    WarpRunning,
    WarpRedirect,
    WarpKilled,
    WarpLaunch
  } warp_state_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // dut inputs
  ctrl_t ctrl;
  logic launch_valid;
  launch_t launch;
  logic [W-1:0] warp_kill;
  warp_info_t [W-1:0] warp_info;
  logic [W-1:0] sched_fetch_eligible;
  logic simt_fetch_redirect_valid;
  warp_id_t simt_fetch_redirect_warp;
  pc_t simt_fetch_redirect_pc;
  logic sched_decode_pop_valid;
  warp_id_t sched_decode_pop_warp;
  logic icache_arready;
  logic icache_rvalid;
  logic [AxiIdWidth-1:0] icache_rid;
  logic [AxiDataWidth-1:0] icache_rdata;
  logic [AxiRespWidth-1:0] icache_rresp;
  logic icache_rlast;

  // dut outputs
  logic icache_arvalid;
  logic [AxiIdWidth-1:0] icache_arid;
  logic [AddrWidth-1:0] icache_araddr;
  logic [AxiLenWidth-1:0] icache_arlen;
  logic [AxiSizeWidth-1:0] icache_arsize;
  logic [AxiBurstWidth-1:0] icache_arburst;
  logic icache_rready;
  logic fetch_event_miss;
  logic fetch_decode_valid;
  fetch_packet_t fetch_decode_packet;
  pc_t [W-1:0] fetch_decode_pc;
  logic decode_fetch_credit_valid;
  warp_id_t decode_fetch_credit_warp;
  logic [W-1:0] decode_sched_head_valid;
  inst_t [W-1:0] decode_sched_head;
  logic [W-1:0] decode_sched_next_valid;
  pc_t [W-1:0] decode_sb_next_pc;

  orw_fetch #(
      .PartitionId(Partition)
  ) u_fetch (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl                     (ctrl),
      .launch_valid             (launch_valid),
      .launch                   (launch),
      .warp_kill                (warp_kill),
      .sched_fetch_eligible     (sched_fetch_eligible),
      .simt_fetch_redirect_valid(simt_fetch_redirect_valid),
      .simt_fetch_redirect_warp (simt_fetch_redirect_warp),
      .simt_fetch_redirect_pc   (simt_fetch_redirect_pc),
      .decode_fetch_credit_valid(decode_fetch_credit_valid),
      .decode_fetch_credit_warp (decode_fetch_credit_warp),
      .fetch_decode_valid       (fetch_decode_valid),
      .fetch_decode_packet      (fetch_decode_packet),
      .fetch_decode_pc          (fetch_decode_pc),
      .icache_arvalid           (icache_arvalid),
      .icache_arready           (icache_arready),
      .icache_arid              (icache_arid),
      .icache_araddr            (icache_araddr),
      .icache_arlen             (icache_arlen),
      .icache_arsize            (icache_arsize),
      .icache_arburst           (icache_arburst),
      .icache_rvalid            (icache_rvalid),
      .icache_rready            (icache_rready),
      .icache_rid               (icache_rid),
      .icache_rdata             (icache_rdata),
      .icache_rresp             (icache_rresp),
      .icache_rlast             (icache_rlast),
      .fetch_event_miss         (fetch_event_miss)
  );

  orw_decode #(
      .PartitionId(Partition)
  ) u_decode (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .launch_valid             (launch_valid),
      .launch                   (launch),
      .warp_kill                (warp_kill),
      .warp_info                (warp_info),
      .fetch_decode_valid       (fetch_decode_valid),
      .fetch_decode_packet      (fetch_decode_packet),
      .fetch_decode_pc          (fetch_decode_pc),
      .decode_fetch_credit_valid(decode_fetch_credit_valid),
      .decode_fetch_credit_warp (decode_fetch_credit_warp),
      .sched_decode_pop_valid   (sched_decode_pop_valid),
      .sched_decode_pop_warp    (sched_decode_pop_warp),
      .decode_sched_head_valid  (decode_sched_head_valid),
      .decode_sched_head        (decode_sched_head),
      .decode_sched_next_valid  (decode_sched_next_valid),
      .decode_sb_next_pc        (decode_sb_next_pc)
  );

  always #5 clk = ~clk;

  // random numbers
  logic [63:0] rng_state;

  function automatic int unsigned rand_u32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[47:16];
  endfunction

  function automatic int unsigned rand_below(int unsigned n);
    return rand_u32() % n;
  endfunction

  function automatic bit chance(int unsigned percent_x10);
    return rand_below(1000) < percent_x10;
  endfunction

  // memory image
  logic [63:0] mem[MemWords];

  function automatic logic [7:0] reg_index();
    return chance(20) ? 8'(rand_below(256)) : 8'(rand_below(40));
  endfunction

  function automatic logic [63:0] make_word(logic [7:0] op);
    logic [63:0] word;
    logic [7:0] d, a, b, c;
    logic [2:0] hd, ha, hb, hc;
    logic [15:0] imm;
    string fmt;
    fmt = model_format(op);
    d = reg_index();
    a = reg_index();
    b = reg_index();
    c = reg_index();
    hd = 3'(rand_below(8));
    ha = 3'(rand_below(8));
    hb = 3'(rand_below(8));
    hc = 3'(rand_below(8));
    imm = 16'(rand_u32());
    word = '0;
    word[7:0] = op;
    word[10:8] = 3'(rand_below(8));
    word[11] = 1'(rand_below(2));
    case (fmt)
      "imm": word[43:28] = imm;
      "b": word[15:12] = 4'(rand_below(16));
      "a": {word[27:20], word[49:47]} = {a, ha};
      "r1": {word[19:12], word[27:20], word[46:44], word[49:47]} = {d, a, hd, ha};
      "r2": begin
        {word[19:12], word[27:20], word[35:28]} = {d, a, b};
        {word[46:44], word[49:47], word[52:50]} = {hd, ha, hb};
      end
      "r3": begin
        {word[19:12], word[27:20], word[35:28], word[43:36]} = {d, a, b, c};
        {word[46:44], word[49:47], word[52:50], word[55:53]} = {hd, ha, hb, hc};
      end
      "ri", "st": begin
        {word[19:12], word[27:20], word[43:28]} = {d, a, imm};
        {word[46:44], word[49:47]} = {hd, ha};
      end
      "di": {word[19:12], word[43:28], word[46:44]} = {d, imm, hd};
      "p2", "p1i": begin
        word[14:12] = 3'(rand_below(7));
        word[17:15] = 3'(rand_below(op == 8'h36 ? 6 : 8));
        word[27:20] = a;
        word[49:47] = ha;
        if (fmt == "p2") {word[35:28], word[52:50]} = {b, hb};
        else word[43:28] = imm;
      end
      "sel": begin
        {word[19:12], word[27:20], word[35:28]} = {d, a, b};
        {word[46:44], word[49:47], word[52:50]} = {hd, ha, hb};
        word[38:36] = 3'(rand_below(8));
      end
      "s2r": {word[19:12], word[22:20], word[46:44]} = {d, 3'(rand_below(2)), hd};
      default: ;
    endcase
    return word;
  endfunction

  localparam logic [7:0] Opcodes[62] = '{
      8'h00,
      8'h01,
      8'h02,
      8'h03,
      8'h04,
      8'h05,
      8'h06,
      8'h10,
      8'h11,
      8'h12,
      8'h13,
      8'h14,
      8'h15,
      8'h16,
      8'h17,
      8'h18,
      8'h19,
      8'h1a,
      8'h1b,
      8'h1c,
      8'h1d,
      8'h1e,
      8'h1f,
      8'h20,
      8'h22,
      8'h23,
      8'h24,
      8'h25,
      8'h26,
      8'h27,
      8'h28,
      8'h29,
      8'h2a,
      8'h2c,
      8'h30,
      8'h31,
      8'h32,
      8'h33,
      8'h34,
      8'h35,
      8'h36,
      8'h37,
      8'h38,
      8'h39,
      8'h40,
      8'h41,
      8'h42,
      8'h43,
      8'h44,
      8'h45,
      8'h50,
      8'h51,
      8'h52,
      8'h53,
      8'h54,
      8'h55,
      8'h56,
      8'h57,
      8'h58,
      8'h59,
      8'h5a,
      8'h60
  };

  function automatic logic [63:0] random_word();
    logic [ 7:0] op;
    logic [63:0] word;
    if (chance(80)) op = 8'(2 + rand_below(6));
    else if (chance(5)) op = 8'h61;
    else op = Opcodes[rand_below(62)];
    word = make_word(op);
    if (chance(15)) word[8+rand_below(56)] ^= 1'b1;
    if (chance(3)) word = {rand_u32(), rand_u32()};
    return word;
  endfunction

  function automatic void fill_memory();
    for (int i = 0; i < MemWords; i++) mem[i] = random_word();
  endfunction

  // straight-line code ending in a branch
  function automatic void fill_straight(int unsigned addr, int words);
    for (int i = 0; i < words; i++) begin
      mem[(addr>>3)+i] = {
        8'h00, 3'd0, 3'd1, 3'd2, 3'd7, 8'd0, 8'd2, 8'd1, 8'(i % 8), 1'b0, 3'd7, 8'h10
      };
    end
    mem[(addr>>3)+words] = {8'h00, 12'h0, 16'h0, 8'd0, 8'd0, 1'b0, 3'd7, 8'h02};
  endfunction

  // movi words ending in an exit
  function automatic void fill_moves(int unsigned addr, int words);
    for (int i = 0; i < words; i++) begin
      mem[(addr>>3)+i] = {20'h0, 16'(i), 8'h0, 8'(i), 1'b0, 3'd7, 8'h2a};
    end
    mem[(addr>>3)+words] = {52'h0, 1'b0, 3'd7, 8'h06};
  endfunction

  function automatic void rewrite_straight(int unsigned addr, int words);
    for (int i = 0; i < words; i++) mem[(addr>>3)+i][19:12] = 8'(8 + i % 8);
  endfunction

  function automatic bit error_line(int unsigned addr);
    int unsigned line;
    line = addr >> OffsetWidth;
    return (line * 7) % 61 == 5;
  endfunction

  // reference decode, written from the instruction set tables
  function automatic string model_format(logic [7:0] op);
    case (op)
      8'h00, 8'h05, 8'h06, 8'h07: return "none";
      8'h02: return "imm";
      8'h01, 8'h04: return "b";
      8'h03: return "a";
      8'h10, 8'h11, 8'h12, 8'h13, 8'h14, 8'h15, 8'h16, 8'h17, 8'h18, 8'h19, 8'h30, 8'h32, 8'h33,
      8'h34, 8'h50, 8'h51, 8'h52, 8'h53, 8'h54, 8'h55, 8'h56, 8'h57, 8'h58, 8'h59, 8'h5a:
      return "r2";
      8'h1a, 8'h1d, 8'h37, 8'h38, 8'h40, 8'h41, 8'h42, 8'h43, 8'h44, 8'h45: return "r1";
      8'h31, 8'h35: return "r3";
      8'h1b: return "sel";
      8'h1c, 8'h36: return "p2";
      8'h2c: return "p1i";
      8'h1e, 8'h2a: return "di";
      8'h1f: return "s2r";
      8'h20, 8'h22, 8'h23, 8'h24, 8'h25, 8'h26, 8'h27, 8'h28, 8'h29, 8'h39, 8'h60: return "ri";
      8'h61: return "st";
      default: return "";
    endcase
  endfunction

  function automatic inst_t fault_entry(logic [31:0] pc, cause_e cause, logic [7:0] op);
    inst_t e;
    e = '0;
    e.fault = 1'b1;
    e.cause = cause;
    e.pc = pc;
    e.opcode = opcode_e'(op);
    e.port = PortCtrl;
    e.guard = 3'd7;
    return e;
  endfunction

  function automatic inst_t model_decode(logic [63:0] word, logic [31:0] pc, int reg_count);
    inst_t e;
    string fmt;
    logic [7:0] op, d, a, b, c;
    logic [2:0] hd, ha, hb, hc;
    bit bad;
    bit range;
    op = word[7:0];
    d = word[19:12];
    a = word[27:20];
    b = word[35:28];
    c = word[43:36];
    hd = word[46:44];
    ha = word[49:47];
    hb = word[52:50];
    hc = word[55:53];
    fmt = model_format(op);
    bad = fmt == "" || word[63:56] != 0;
    range = 0;
    case (fmt)
      "none":
      bad |= d != 0 || a != 0 || b != 0 || c != 0 || hd != 0 || ha != 0 || hb != 0 || hc != 0;
      "imm": bad |= d != 0 || a != 0 || hd != 0 || ha != 0 || hb != 0 || hc != 0;
      "b":
      bad |= d[7:4] != 0 || a != 0 || b != 0 || c != 0 || hd != 0 || ha != 0 || hb != 0 || hc != 0;
      "a": begin
        bad |= d != 0 || hd != 0 || b != 0 || c != 0 || hb != 0 || hc != 0;
        range = a >= reg_count;
      end
      "r1": begin
        bad |= b != 0 || c != 0 || hb != 0 || hc != 0;
        range = d >= reg_count || a >= reg_count;
      end
      "r2": begin
        bad |= c != 0 || hc != 0;
        range = d >= reg_count || a >= reg_count || b >= reg_count;
      end
      "r3": range = d >= reg_count || a >= reg_count || b >= reg_count || c >= reg_count;
      "ri", "st": begin
        bad |= hb != 0 || hc != 0;
        range = d >= reg_count || a >= reg_count;
      end
      "di": begin
        bad |= a != 0 || ha != 0 || hb != 0 || hc != 0;
        range = d >= reg_count;
      end
      "p2", "p1i": begin
        bad |= d[7:6] != 0 || d[2:0] == 7 || hd != 0 || hc != 0;
        if (op == 8'h36) bad |= d[5:3] >= 6;
        if (fmt == "p2") begin
          bad |= c != 0;
          range = a >= reg_count || b >= reg_count;
        end else begin
          bad |= hb != 0;
          range = a >= reg_count;
        end
      end
      "sel": begin
        bad |= c[7:3] != 0 || hc != 0;
        range = d >= reg_count || a >= reg_count || b >= reg_count;
      end
      "s2r": begin
        bad |= a[7:3] != 0 || a[2:0] > 1 || ha != 0 || b != 0 || c != 0 || hb != 0 || hc != 0;
        range = d >= reg_count;
      end
      default: ;
    endcase
    if (bad) return fault_entry(pc, CauseIllegal, op);
    if (range) return fault_entry(pc, CauseRegRange, op);

    e = '0;
    e.pc = pc;
    e.opcode = opcode_e'(op);
    e.guard = word[10:8];
    e.guard_negate = word[11];
    case (op[7:4])
      4'h0: e.port = PortCtrl;
      4'h1, 4'h2: e.port = PortAlu;
      4'h3: e.port = PortFma;
      4'h4: e.port = PortSfu;
      4'h5: e.port = PortMedia;
      default: e.port = PortLsu;
    endcase
    e.is_control = op[7:4] == 0;
    e.is_load = op == 8'h60;
    e.is_store = op == 8'h61;
    if (fmt inside {"r1", "r2", "r3", "ri", "di", "sel", "s2r"}) begin
      e.dst_valid = 1;
      e.dst = d;
      e.dst_hint = hd;
    end
    if (fmt inside {"p2", "p1i"}) begin
      e.dst_valid = 1;
      e.dst_predicate = 1;
      e.dst = {5'd0, d[2:0]};
      e.func = d[5:3];
    end
    if (fmt == "s2r") e.func = a[2:0];
    if (fmt == "b") e.barrier = d[3:0];
    if (fmt inside {"a", "r1", "r2", "r3", "ri", "st", "p2", "p1i", "sel"}) begin
      e.src_valid[0] = 1;
      e.src[0] = a;
      e.src_hint[0] = ha;
    end
    if (fmt inside {"r2", "r3", "p2", "sel"}) begin
      e.src_valid[1] = 1;
      e.src[1] = b;
      e.src_hint[1] = hb;
    end
    if (fmt == "st") begin
      e.src_valid[1] = 1;
      e.src[1] = d;
      e.src_hint[1] = hd;
    end
    if (fmt == "r3") begin
      e.src_valid[2] = 1;
      e.src[2] = c;
      e.src_hint[2] = hc;
    end
    if (fmt == "sel") begin
      e.pred_src_valid = 1;
      e.pred_src = c[2:0];
    end
    if (fmt inside {"imm", "ri", "st", "di", "p1i"}) begin
      e.imm_valid = 1;
      e.imm = word[43:28];
    end
    return e;
  endfunction

  // code window of the model, set with the registers of the dut
  logic [31:0] code_base;
  logic [31:0] code_limit;

  function automatic inst_t expected_entry(logic [31:0] pc, int reg_count);
    if (pc < code_base || pc >= code_limit) return fault_entry(pc, CausePcWindow, 8'h00);
    if (pc[2:0] != 0) return fault_entry(pc, CausePcMisaligned, 8'h00);
    if (error_line(pc)) return fault_entry(pc, CauseFetchError, 8'h00);
    return model_decode(mem[pc>>3], pc, reg_count);
  endfunction

  function automatic bit redirects(logic [7:0] op);
    return op inside {8'h02, 8'h03, 8'h04, 8'h05, 8'h06, 8'h07};
  endfunction

  // warp model
  warp_state_e state[W];
  logic [31:0] expect_pc[W];
  int reg_count[W];
  longint event_time[W];
  int hungry[W];
  int longest_wait;
  int checked;
  int faults_seen;
  int errors;
  longint cycle;
  longint last_pop;
  int random_targets;
  bit launch_waiting[W];
  logic [31:0] launch_pc[W];
  int launch_checks;

  // axi slave model
  bit ar_busy[MissRegisters];
  logic [31:0] ar_addr[MissRegisters];
  longint ar_ready_at[MissRegisters];
  int beat_next[MissRegisters];
  logic [127:0] ar_data[MissRegisters][LineBeats];
  bit beat_error[MissRegisters];
  int latency_min;
  int latency_max;
  int axi_bursts;
  int axi_interleaved;
  int last_rid;
  bit ar_offer;
  int ar_offer_id;
  logic [31:0] ar_offer_addr;
  bit r_offer;
  bit invalidate_request;
  bit record_ar;
  logic [31:0] ar_log[$];

  // stimulus knobs
  int pop_rate;
  int kill_rate;
  int eligible_flip_rate;
  bit random_mode;

  task automatic fail(string msg);
    $display("ERROR at cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  function automatic logic [31:0] random_target();
    logic [31:0] pc;
    if (chance(30)) pc = CodeBase - 32'(8 * (1 + rand_below(8)));
    else if (chance(30)) pc = CodeLimit + 32'(8 * rand_below(8));
    else if (chance(20)) pc = 32'h1000 + 32'(rand_below(64) * 8) + 32'(1 + rand_below(7));
    else if (chance(700)) pc = 32'h1000 + 32'(rand_below(768) * 8);
    else pc = CodeBase + 32'(rand_below((CodeLimit - CodeBase) / 8) * 8);
    return pc;
  endfunction

  task automatic start_kill(int w);
    state[w] = WarpKilled;
    warp_kill[w] = 1'b1;
    event_time[w] = cycle + 1 + longint'(rand_below(40));
  endtask

  task automatic reset_models();
    for (int w = 0; w < W; w++) begin
      state[w] = WarpLaunch;
      event_time[w] = cycle + 2 + longint'(rand_below(40));
      hungry[w] = 0;
    end
    for (int m = 0; m < MissRegisters; m++) ar_busy[m] = 0;
    for (int w = 0; w < W; w++) launch_waiting[w] = 1'b0;
    warp_kill = '0;
    sched_fetch_eligible = '1;
  endtask

  // one cycle of the environment, driven at the falling edge
  task automatic drive_cycle();
    bit launched;
    bit redirected;
    int w;
    int start;

    cycle++;
    launch_valid = 1'b0;
    simt_fetch_redirect_valid = 1'b0;
    sched_decode_pop_valid = 1'b0;
    ctrl.icache_invalidate = invalidate_request;
    invalidate_request = 1'b0;

    if (!rst_n) begin
      if (icache_arvalid || icache_rready) fail("axi valid or ready during reset");
      return;
    end

    // a launched warp names its start pc until its first redirect
    for (int i = 0; i < W; i++) begin
      if (launch_waiting[i]) begin
        if (decode_sb_next_pc[i] != launch_pc[i]) begin
          fail($sformatf("warp %0d next pc %h, start %h", i, decode_sb_next_pc[i], launch_pc[i]));
        end
        launch_checks++;
      end
    end

    // head checks and pops
    for (int i = 0; i < W; i++) begin
      if (decode_sched_head_valid[i] && state[i] == WarpRedirect) begin
        fail($sformatf("warp %0d has a head while waiting for its redirect", i));
      end
    end
    if (chance(pop_rate)) begin
      start = int'(rand_below(W));
      for (int i = 0; i < W; i++) begin
        w = (start + i) % W;
        if (decode_sched_head_valid[w] && state[w] == WarpRunning && !warp_kill[w]) begin
          inst_t want;
          inst_t got;
          got  = decode_sched_head[w];
          want = expected_entry(expect_pc[w], reg_count[w]);
          if (decode_sb_next_pc[w] != got.pc) fail("next pc differs from the head pc");
          if (got !== want) begin
            fail($sformatf("warp %0d pc %h: got %h want %h", w, expect_pc[w], got, want));
          end
          checked++;
          last_pop = cycle;
          sched_decode_pop_valid = 1'b1;
          sched_decode_pop_warp = warp_id_t'(w);
          if (want.fault) begin
            faults_seen++;
            state[w] = WarpKilled;
            event_time[w] = cycle + 1;
          end else if (redirects(want.opcode)) begin
            state[w] = WarpRedirect;
            event_time[w] = cycle + 1 + longint'(rand_below(30));
          end else begin
            expect_pc[w] += 8;
          end
          break;
        end
      end
    end

    // traps, launches and redirects
    launched   = 1'b0;
    redirected = 1'b0;
    start      = int'(rand_below(W));
    for (int i = 0; i < W; i++) begin
      w = (start + i) % W;
      if (random_mode && state[w] == WarpRunning && cycle < 2 * RandomCycles / 3 && chance(
              kill_rate
          )) begin
        start_kill(w);
      end
      if (state[w] == WarpKilled && !warp_kill[w] && cycle >= event_time[w]) start_kill(w);
      if (state[w] == WarpKilled && warp_kill[w] && cycle >= event_time[w] && !launched &&
          random_mode) begin
        state[w] = WarpLaunch;
      end
      if (state[w] == WarpLaunch && cycle >= event_time[w] && !launched) begin
        launched = 1'b1;
        launch_valid = 1'b1;
        launch = '0;
        launch.warp = GlobalWarpWidth'(int'(Partition) * W + w);
        launch.start_pc = 32'h0010_0000 | (32'(cycle) << 3);
        launch_pc[w] = launch.start_pc;
        launch_waiting[w] = 1'b1;
        warp_kill[w] = 1'b0;
        reg_count[w] = chance(100) ? 16 : 64 + int'(rand_below(193));
        warp_info[w].reg_count = RegCountWidth'(reg_count[w]);
        state[w] = WarpRedirect;
        event_time[w] = cycle + 1 + longint'(rand_below(4));
      end else if (state[w] == WarpRedirect && cycle >= event_time[w] && !redirected &&
                   random_mode) begin
        redirected = 1'b1;
        launch_waiting[w] = 1'b0;
        expect_pc[w] = random_target();
        simt_fetch_redirect_valid = 1'b1;
        simt_fetch_redirect_warp = warp_id_t'(w);
        simt_fetch_redirect_pc = expect_pc[w];
        state[w] = WarpRunning;
        random_targets++;
      end
    end

    // eligibility
    for (int i = 0; i < W; i++) begin
      if (random_mode && chance(eligible_flip_rate)) begin
        sched_fetch_eligible[i] = chance(800);
      end
    end
    if (random_mode && chance(1)) ctrl.icache_invalidate = 1'b1;

    // fetch wait of each running warp
    for (int i = 0; i < W; i++) begin
      if (state[i] == WarpRunning && sched_fetch_eligible[i] && !decode_sched_head_valid[i]) begin
        hungry[i]++;
        if (hungry[i] > longest_wait) longest_wait = hungry[i];
      end else begin
        hungry[i] = 0;
      end
    end
  endtask

  // axi read slave with random latency, beat interleaving and error responses
  task automatic drive_axi();
    int pick;
    int count;
    if (!rst_n) begin
      icache_arready = 1'b0;
      icache_rvalid  = 1'b0;
      ar_offer       = 1'b0;
      r_offer        = 1'b0;
      return;
    end

    // handshakes of the last rising edge
    if (r_offer) begin
      beat_next[icache_rid]++;
      if (beat_next[icache_rid] == LineBeats) ar_busy[icache_rid] = 0;
      icache_rvalid = 1'b0;
    end
    if (ar_offer) begin
      if (ar_busy[ar_offer_id]) fail("arid reused while its burst is outstanding");
      ar_busy[ar_offer_id] = 1;
      ar_addr[ar_offer_id] = ar_offer_addr;
      ar_ready_at[ar_offer_id] = cycle + latency_min +
          longint'(rand_below(32'(latency_max - latency_min + 1)));
      beat_next[ar_offer_id] = 0;
      beat_error[ar_offer_id] = error_line(ar_offer_addr);
      for (int b = 0; b < LineBeats; b++) begin
        ar_data[ar_offer_id][b] = {mem[(ar_offer_addr>>3)+2*b+1], mem[(ar_offer_addr>>3)+2*b]};
      end
      axi_bursts++;
    end

    // address channel
    icache_arready = chance(700);
    ar_offer = icache_arvalid && icache_arready;
    if (ar_offer) begin
      ar_offer_id   = int'(icache_arid);
      ar_offer_addr = icache_araddr;
      if (record_ar) ar_log.push_back(icache_araddr);
      if (icache_araddr[5:0] != 0 || icache_arlen != 3 || icache_arsize != 4 ||
          icache_arburst != 1) begin
        fail("bad burst format");
      end
    end

    // read data, beats of the two ids interleaved at random
    if (!icache_rvalid && chance(800)) begin
      count = 0;
      pick  = -1;
      for (int m = 0; m < MissRegisters; m++) begin
        if (ar_busy[m] && cycle >= ar_ready_at[m]) begin
          count++;
          if (pick < 0 || chance(500)) pick = m;
        end
      end
      if (pick >= 0) begin
        if (count > 1 && pick != last_rid && beat_next[last_rid] != 0) axi_interleaved++;
        last_rid = pick;
        icache_rvalid = 1'b1;
        icache_rid = AxiIdWidth'(pick);
        icache_rdata = ar_data[pick][beat_next[pick]];
        icache_rresp = 2'b00;
        if (beat_error[pick] && (beat_next[pick] == 2 || chance(300))) begin
          icache_rresp = chance(500) ? 2'b10 : 2'b11;
        end
        icache_rlast = beat_next[pick] == LineBeats - 1;
      end
    end
    r_offer = icache_rvalid && icache_rready;
  endtask

  task automatic tick();
    @(negedge clk);
    drive_axi();
    drive_cycle();
  endtask

  task automatic pulse_reset(int cycles);
    rst_n = 1'b0;
    for (int i = 0; i < cycles; i++) tick();
    rst_n = 1'b1;
    reset_models();
  endtask

  // directed redirect of one warp
  task automatic steer(int w, logic [31:0] pc);
    simt_fetch_redirect_valid = 1'b1;
    simt_fetch_redirect_warp = warp_id_t'(w);
    simt_fetch_redirect_pc = pc;
    expect_pc[w] = pc;
    launch_waiting[w] = 1'b0;
    state[w] = WarpRunning;
  endtask

  // directed launch of one warp, checked from the next cycle on
  task automatic launch_warp(int w, logic [31:0] pc);
    launch_valid = 1'b1;
    launch = '0;
    launch.warp = GlobalWarpWidth'(int'(Partition) * W + w);
    launch.start_pc = pc;
    launch.reg_count = RegCountWidth'(reg_count[w]);
    launch_pc[w] = pc;
    launch_waiting[w] = 1'b1;
  endtask

  task automatic set_window(logic [31:0] base, logic [31:0] limit);
    code_base = base;
    code_limit = limit;
    ctrl.code_base = base;
    ctrl.code_limit = limit;
  endtask

  task automatic settle();
    for (int i = 0; i < W; i++) begin
      if (state[i] == WarpRedirect) state[i] = WarpIdle;
    end
  endtask

  // three warps on three lines of one set
  task automatic three_lines();
    int wait_limit;
    longint start;
    int first_wait[3];
    fill_straight(32'h2000, 63);
    fill_straight(32'h2800, 63);
    fill_straight(32'h3000, 63);
    latency_min = 40;
    latency_max = 40;
    pop_rate = 1000;
    longest_wait = 0;
    for (int i = 0; i < 3; i++) first_wait[i] = -1;
    invalidate_request = 1'b1;
    tick();
    settle();
    start = cycle;
    steer(0, 32'h2000);
    tick();
    steer(1, 32'h2800);
    tick();
    steer(2, 32'h3000);
    while (cycle < start + 3000 && !(state[0] == WarpRedirect && state[1] == WarpRedirect &&
                                     state[2] == WarpRedirect)) begin
      for (int i = 0; i < 3; i++) begin
        if (first_wait[i] < 0 && decode_sched_head_valid[i]) first_wait[i] = int'(cycle - start);
      end
      tick();
    end
    // every refill of the set gives each of the three warps at least one lookup
    wait_limit = 3 * (latency_max + 2 * LineBeats + 4 * 3);
    $display(
        "three lines in one set: first delivery after %0d %0d %0d cycles, longest wait %0d, bound %0d",
        first_wait[0], first_wait[1], first_wait[2], longest_wait, wait_limit);
    for (int i = 0; i < 3; i++) begin
      if (state[i] != WarpRedirect) fail($sformatf("warp %0d did not finish its line walk", i));
    end
    if (longest_wait > wait_limit) fail("fetch wait over its bound with three lines in one set");
    settle();
  endtask

  // waiters that trap or are demoted must not pin their lines
  task automatic trapped_waiters();
    longint start;
    int waited;
    fill_straight(32'h4000, 7);
    fill_straight(32'h4800, 7);
    fill_straight(32'h5000, 7);
    fill_straight(32'h6000, 7);
    fill_straight(32'h6800, 7);
    fill_straight(32'h7000, 7);
    latency_min = 200;
    latency_max = 200;
    invalidate_request = 1'b1;
    tick();
    steer(3, 32'h4000);
    tick();
    steer(4, 32'h4800);
    for (int i = 0; i < 6; i++) tick();
    warp_kill[3] = 1'b1;
    state[3] = WarpIdle;
    sched_fetch_eligible[4] = 1'b0;
    state[4] = WarpIdle;
    for (int i = 0; i < 250; i++) tick();
    latency_min = 20;
    latency_max = 20;
    start = cycle;
    steer(5, 32'h5000);
    while (cycle < start + 2000 && !decode_sched_head_valid[5]) tick();
    waited = int'(cycle - start);
    $display("trapped and demoted waiters: third line delivered after %0d cycles", waited);
    if (!decode_sched_head_valid[5]) fail("a third line of a set pinned by a trapped waiter hangs");
    while (cycle < start + 2000 && state[5] != WarpRedirect) tick();
    if (state[5] != WarpRedirect) fail("warp 5 stalled in its line walk");

    // same again with the release while the refill is still outstanding
    latency_min = 300;
    latency_max = 300;
    steer(6, 32'h6000);
    tick();
    steer(7, 32'h6800);
    for (int i = 0; i < 5; i++) tick();
    sched_fetch_eligible[6] = 1'b0;
    sched_fetch_eligible[7] = 1'b0;
    for (int i = 0; i < 20; i++) tick();
    sched_fetch_eligible[6] = 1'b1;
    sched_fetch_eligible[7] = 1'b1;
    latency_min = 20;
    latency_max = 20;
    start = cycle;
    steer(8, 32'h7000);
    while (cycle < start + 3000 && !(state[6] == WarpRedirect && state[7] == WarpRedirect &&
                                     state[8] == WarpRedirect)) begin
      tick();
    end
    $display("demoted waiters while the refill is outstanding: done after %0d cycles",
             cycle - start);
    if (state[8] != WarpRedirect || state[6] != WarpRedirect || state[7] != WarpRedirect) begin
      fail("warps stalled after waiters were released during the refill");
    end
    settle();
  endtask

  // misses refused while both registers are busy get their lines in the order they were refused
  task automatic misses_in_order();
    localparam int Lines = 10;
    localparam int Busy = 2;
    int order[Lines] = '{10, 11, 20, 13, 18, 12, 22, 15, 17, 14};
    logic [31:0] line_addr[Lines];
    int first_request[Lines];
    int waited[Lines];
    int longest;
    int next;
    bit done;
    longint start;
    int saved_latency_min;
    int saved_latency_max;
    int saved_pop_rate;

    saved_latency_min = latency_min;
    saved_latency_max = latency_max;
    saved_pop_rate = pop_rate;
    for (int i = 0; i < Lines; i++) begin
      line_addr[i] = 32'h9000 + 32'(i * LineBytes);
      fill_straight(line_addr[i], 7);
      first_request[i] = -1;
      waited[i] = -1;
    end
    latency_min = 100;
    latency_max = 100;
    pop_rate = 1000;
    invalidate_request = 1'b1;
    tick();
    ar_log.delete();
    record_ar = 1'b1;
    start = cycle;
    for (int i = 0; i < Lines; i++) begin
      steer(order[i], line_addr[i]);
      for (int t = 0; t < (i < Busy ? 6 : 4); t++) tick();
    end
    done = 1'b0;
    while (cycle < start + 6000 && !done) begin
      done = 1'b1;
      for (int i = 0; i < Lines; i++) begin
        if (waited[i] < 0 && decode_sched_head_valid[order[i]]) waited[i] = int'(cycle - start);
        if (state[order[i]] != WarpRedirect) done = 1'b0;
      end
      tick();
    end
    record_ar = 1'b0;

    // the first request of each line, in the order the lines were steered
    for (int r = 0; r < ar_log.size(); r++) begin
      for (int i = 0; i < Lines; i++) begin
        if (ar_log[r] == line_addr[i] && first_request[i] < 0) first_request[i] = r;
      end
    end
    next = -1;
    longest = 0;
    for (int i = 0; i < Lines; i++) begin
      if (first_request[i] < 0) begin
        fail($sformatf("line %h of warp %0d never requested", line_addr[i], order[i]));
      end else if (first_request[i] < next) begin
        fail($sformatf("line %h of warp %0d requested out of arrival order", line_addr[i], order[i]
             ));
      end
      if (first_request[i] > next) next = first_request[i];
      if (waited[i] > longest) longest = waited[i];
    end
    $display("refused misses in arrival order: %0d lines, longest first delivery %0d cycles",
             Lines, longest);
    if (!done) fail("warps stalled behind refused misses");
    latency_min = saved_latency_min;
    latency_max = saved_latency_max;
    pop_rate = saved_pop_rate;
    settle();
  endtask

  function automatic bit refill_outstanding(logic [31:0] addr);
    for (int m = 0; m < MissRegisters; m++) begin
      if (ar_busy[m] && ar_addr[m] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // code rewritten behind an invalidate, once during a refill and once after a hit
  task automatic invalidate_checks();
    longint start;
    fill_straight(32'h8040, 7);
    fill_straight(32'h8080, 7);
    latency_min = 100;
    latency_max = 100;
    steer(10, 32'h8040);
    start = cycle;
    while (cycle < start + 100 && !refill_outstanding(32'h8040)) tick();
    if (!refill_outstanding(32'h8040)) fail("no refill for the line to be rewritten");
    rewrite_straight(32'h8040, 7);
    invalidate_request = 1'b1;
    start = cycle;
    while (cycle < start + 1000 && state[10] == WarpRunning) tick();
    if (state[10] != WarpRedirect) fail("line rewritten during its refill not fetched again");

    latency_min = 10;
    latency_max = 10;
    steer(11, 32'h8080);
    start = cycle;
    while (cycle < start + 1000 && state[11] == WarpRunning) tick();
    rewrite_straight(32'h8080, 7);
    invalidate_request = 1'b1;
    tick();
    steer(12, 32'h8080);
    start = cycle;
    while (cycle < start + 1000 && state[12] == WarpRunning) tick();
    if (state[11] != WarpRedirect || state[12] != WarpRedirect) begin
      fail("line rewritten after a hit not fetched again");
    end
    $display("invalidate during a refill and after a hit: checked");
    settle();
  endtask

  // run one warp from pc until the model pops its fault or its redirecting opcode
  task automatic run_warp(int w, logic [31:0] pc);
    longint start;
    steer(w, pc);
    start = cycle;
    tick();
    while (cycle < start + 2000 && state[w] == WarpRunning) tick();
  endtask

  task automatic run_to_fault(int w, logic [31:0] pc, logic [31:0] fault_pc, string name);
    run_warp(w, pc);
    if (state[w] != WarpKilled) begin
      fail($sformatf("%s: warp %0d did not stop on a fault", name, w));
    end else if (expect_pc[w] != fault_pc) begin
      fail($sformatf("%s: warp %0d faulted at %h, expected %h", name, w, expect_pc[w], fault_pc));
    end
  endtask

  task automatic run_to_stop(int w, logic [31:0] pc);
    run_warp(w, pc);
    if (state[w] != WarpRedirect) fail($sformatf("warp %0d did not reach its branch", w));
  endtask

  // window bounds on the second word of a pair
  task automatic pair_window();
    int faults_before;
    fill_moves(32'hB658, 6);
    mem[32'hB690>>3] = mem[32'hB688>>3];
    fill_moves(32'hB280, 3);
    latency_min = 20;
    latency_max = 20;
    pop_rate = 1000;
    set_window(32'hB288, 32'hB688);
    invalidate_request = 1'b1;
    tick();
    faults_before = faults_seen;
    run_to_fault(13, 32'hB680, 32'hB688, "limit on a missing pair");
    run_to_fault(14, 32'hB680, 32'hB688, "limit on a cached pair");
    run_to_fault(15, 32'hB658, 32'hB688, "limit reached from the line before");
    run_to_fault(16, 32'hB280, 32'hB280, "base on the second word");
    $display("code window cutting a pair: %0d faults checked", faults_seen - faults_before);
    set_window(CodeBase, CodeLimit);
    settle();
  endtask

  // launches into used slots, with the old buffer empty and full
  task automatic launch_next_pc();
    fill_straight(32'hC000, 5);
    fill_straight(32'hC1B0, 3);
    fill_straight(32'hC400, 7);
    fill_straight(32'hC5B8, 3);
    latency_min = 10;
    latency_max = 10;
    pop_rate = 1000;
    run_to_stop(18, 32'hC000);
    tick();
    launch_warp(18, 32'hC1B0);
    for (int i = 0; i < 6; i++) tick();
    run_to_stop(18, 32'hC1B0);

    pop_rate = 0;
    steer(19, 32'hC400);
    for (int i = 0; i < 60; i++) tick();
    if (!decode_sched_next_valid[19]) fail("warp 19 did not fill its buffer before its launch");
    state[19] = WarpIdle;
    launch_warp(19, 32'hC5B8);
    for (int i = 0; i < 6; i++) tick();
    pop_rate = 1000;
    run_to_stop(19, 32'hC5B8);
    $display("launch into a used slot: %0d next pc checks", launch_checks);
    settle();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    errors = 0;
    cycle = 0;
    checked = 0;
    faults_seen = 0;
    longest_wait = 0;
    axi_bursts = 0;
    axi_interleaved = 0;
    last_rid = 0;
    ar_offer = 1'b0;
    r_offer = 1'b0;
    invalidate_request = 1'b0;
    record_ar = 1'b0;
    random_targets = 0;
    launch_checks = 0;
    random_mode = 1'b0;
    pop_rate = 700;
    kill_rate = 1;
    eligible_flip_rate = 5;
    latency_min = 2;
    latency_max = 60;
    fill_memory();

    ctrl = '0;
    set_window(CodeBase, CodeLimit);
    launch_valid = 1'b0;
    launch = '0;
    warp_kill = '0;
    warp_info = '0;
    for (int w = 0; w < W; w++) begin
      reg_count[w] = 256;
      warp_info[w].reg_count = RegCountWidth'(256);
      state[w] = WarpIdle;
    end
    sched_fetch_eligible = '1;
    simt_fetch_redirect_valid = 1'b0;
    simt_fetch_redirect_warp = '0;
    simt_fetch_redirect_pc = '0;
    sched_decode_pop_valid = 1'b0;
    sched_decode_pop_warp = '0;
    icache_arready = 1'b0;
    icache_rvalid = 1'b0;
    icache_rid = '0;
    icache_rdata = '0;
    icache_rresp = '0;
    icache_rlast = 1'b0;

    // reset, then a redirect in the first cycle after it
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int w = 0; w < W; w++) state[w] = WarpIdle;
    steer(9, 32'h1000);
    tick();
    while (state[9] == WarpRunning && cycle < 2000) tick();
    if (state[9] == WarpRunning) fail("first fetch after reset did not complete");
    settle();

    three_lines();
    trapped_waiters();
    invalidate_checks();
    misses_in_order();
    pair_window();
    launch_next_pc();

    // random traffic with resets in the middle
    fill_memory();
    random_mode = 1'b1;
    last_pop = cycle;
    pulse_reset(2);
    while (cycle < RandomCycles) begin
      tick();
      if (cycle == RandomCycles / 3 || cycle == 2 * RandomCycles / 3) begin
        pulse_reset(1 + int'(rand_below(4)));
        last_pop = cycle;
        // the first cycle after reset carries a redirect
        state[0] = WarpRunning;
        steer(0, 32'h1000);
      end
      if (cycle - last_pop > HangCycles) begin
        fail("no instruction popped for too long");
        break;
      end
    end

    $display(
        "random traffic: %0d instructions checked, %0d faults, %0d bursts, %0d interleaved beats, longest fetch wait %0d",
        checked, faults_seen, axi_bursts, axi_interleaved, longest_wait);
    $display("next pc after launches: %0d checks in all", launch_checks);
    if (longest_wait > RandomWaitBound) fail("longest fetch wait over its bound in random traffic");
    if (checked < 10000) fail("too few instructions checked");
    if (axi_interleaved == 0) fail("no interleaved read data seen");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL with %0d errors", errors);
    $finish;
  end

endmodule
