#include "orw_regtest.h"

#include <cstdarg>
#include <cstdio>
#include <deque>
#include <type_traits>
#include <vector>

#include "Vorw_top.h"
#include "orw_ports.h"
#include "orw_regs.h"

namespace orw {
namespace {

constexpr uint32_t kUnmapped[] = {0x03Cu, 0x078u, 0x100u, 0xFFCu};
constexpr uint32_t kReadOnly[] = {ORW_ERRQ_LOST,      ORW_ERRQ_INFO,    ORW_ERRQ_PC,    ORW_ERRQ_MASK,
                                  ORW_ID,             ORW_CNT_CYCLES,   ORW_CNT_ISSUED_P0,
                                  ORW_CNT_BANK_READS, ORW_CNT_SWITCHES, ORW_CNT_YIELDS, ORW_CNT_TRAPS};
constexpr uint32_t kWriteOnly[] = {ORW_ERRQ_POP, ORW_COUNTER_CLEAR};
constexpr uint32_t kLaunchErrors = 40;

struct Access {
  uint32_t data = 0;
  bool error = false;
};

// a failed launch and an APB write placed in chosen cycles, counted from the first cycle of the run
struct Timeline {
  int launch = -1;
  uint32_t launch_index = 0;
  int access = -1;
  uint32_t addr = 0;
  uint32_t data = 0;
  int cycles = 24;
};

struct RwRegister {
  uint32_t addr;
  uint32_t reset;
  uint32_t fields;
};

// CTRL bit 1 is write-one-to-act and reads 0, so it is left out of the read-back mask
constexpr RwRegister kRwRegisters[] = {
    {ORW_CTRL, 0x00000001u, 0x0000000Du},      {ORW_QUANTUM, 0x00000400u, 0x0000FFFFu},
    {ORW_CODE_BASE, 0x00000000u, 0xFFFFFFF8u}, {ORW_CODE_LIMIT, 0xFFFFFFF8u, 0xFFFFFFF8u},
    {ORW_BAR_TIMEOUT, 0x00FFFFFFu, 0x00FFFFFFu}, {ORW_WATCHDOG, 0x00FFFFFFu, 0x00FFFFFFu},
    {ORW_YIELD_QUANTUM, 0x00000040u, 0x000000FFu},
};

class RegisterTest {
 public:
  RegisterTest(Vorw_top *top, bool half_rate, bool first_launch, bool queue_pop = false)
      : top_(top), half_rate_(half_rate), first_launch_(first_launch), queue_pop_(queue_pop) {}
  int run();

 private:
  void fail(const char *format, ...);
  void idle_inputs();
  void tick();
  void reset();
  Access access(bool write, uint32_t addr, uint32_t data = 0, uint32_t strobe = 0xF);
  uint32_t read(uint32_t addr);
  void write(uint32_t addr, uint32_t data);
  void expect(uint32_t addr, uint32_t mask, uint32_t value, const char *what);
  void failed_launch(uint32_t index);
  void set_failed_launch(uint32_t index);
  std::vector<bool> run_timeline(const Timeline &timeline);
  void fill_queue();
  void drain_queue();
  int measure_arrival(uint32_t ctrl, const char *what);

  void reset_values();
  void read_write();
  void slave_errors();
  void error_queue();
  void counter_clear();
  void queue_pop();
  void pop_irq();

  Vorw_top *top_;
  bool half_rate_;
  bool first_launch_;
  bool queue_pop_;
  int failures_ = 0;
  uint64_t cycle_ = 0;
  uint64_t release_cycle_ = 0;
  bool in_reset_ = true;
};

void RegisterTest::fail(const char *format, ...) {
  ++failures_;
  if (failures_ > 40) return;
  std::va_list args;
  va_start(args, format);
  std::printf("cycle %llu: ERROR: ", static_cast<unsigned long long>(cycle_));
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

void RegisterTest::idle_inputs() {
  top_->icache_arready = 0;
  top_->icache_rvalid = 0;
  top_->launch_valid = 0;
  top_->exit_ready = 1;
  top_->alu_dispatch_ready = 0;
  top_->fma_dispatch_ready = 0;
  top_->sfu_dispatch_ready = 0;
  top_->lsu_dispatch_ready = 0;
  top_->media_dispatch_ready = 0;
  top_->alu_result_valid = 0;
  top_->fma_result_valid = 0;
  top_->sfu_result_valid = 0;
  top_->lsu_result_valid = 0;
  top_->media_result_valid = 0;
  top_->apb_psel = 0;
  top_->apb_penable = 0;
  top_->apb_pprot = 0;
}

// inputs are set before the call; outputs are checked before the rising edge
void RegisterTest::tick() {
  top_->clk = 0;
  top_->eval();
  if (!in_reset_ && cycle_ > release_cycle_ && (!top_->apb_pready || !top_->launch_ready)) fail("apb_pready or launch_ready is low out of reset");
  top_->clk = 1;
  top_->eval();
  ++cycle_;
  top_->clk = 0;
  top_->eval();
}

void RegisterTest::reset() {
  idle_inputs();
  in_reset_ = true;
  top_->rst_n = 0;
  for (int index = 0; index < 5; ++index) tick();
  top_->rst_n = 1;
  in_reset_ = false;
  release_cycle_ = cycle_;
}

Access RegisterTest::access(bool write, uint32_t addr, uint32_t data, uint32_t strobe) {
  top_->apb_psel = 1;
  top_->apb_penable = 0;
  top_->apb_pwrite = write;
  top_->apb_paddr = static_cast<std::remove_reference_t<decltype(top_->apb_paddr)>>(addr);
  top_->apb_pwdata = data;
  top_->apb_pstrb = static_cast<std::remove_reference_t<decltype(top_->apb_pstrb)>>(strobe);
  top_->apb_pprot = 5;
  tick();
  top_->apb_penable = 1;
  top_->clk = 0;
  top_->eval();
  Access result;
  if (!top_->apb_pready) fail("APB %s of %03x is not ready in its first access cycle", write ? "write" : "read", addr);
  result.data = top_->apb_prdata;
  result.error = top_->apb_pslverr;
  tick();
  top_->apb_psel = 0;
  top_->apb_penable = 0;
  return result;
}

uint32_t RegisterTest::read(uint32_t addr) {
  const Access result = access(false, addr);
  if (result.error) fail("read of %03x returned PSLVERR", addr);
  return result.data;
}

void RegisterTest::write(uint32_t addr, uint32_t data) {
  if (access(true, addr, data).error) fail("write of %08x to %03x returned PSLVERR", data, addr);
}

void RegisterTest::expect(uint32_t addr, uint32_t mask, uint32_t value, const char *what) {
  const uint32_t seen = read(addr);
  if ((seen & mask) != (value & mask))
    fail("%s: %03x reads %08x under mask %08x, expected %08x", what, addr, seen & mask, mask, value & mask);
}

// reg_count 0 fails the launch checks, so each launch only queues a record
void RegisterTest::failed_launch(uint32_t index) {
  set_failed_launch(index);
  // ready is registered, so a launch presented in the first cycle after reset is taken in the second
  for (int wait = 0;; ++wait) {
    top_->clk = 0;
    top_->eval();
    if (top_->launch_ready) break;
    if (wait == 1 || cycle_ > release_cycle_) {
      fail("launch %u not accepted", index);
      break;
    }
    tick();
  }
  tick();
  top_->launch_valid = 0;
}

void RegisterTest::set_failed_launch(uint32_t index) {
  using namespace launch_bits;
  top_->launch_valid = 1;
  set_bits(top_->launch, kWarp, 6, index % 48);
  set_bits(top_->launch, kCta, 16, 0x500u + index);
  set_bits(top_->launch, kBarrier, 4, index % 16);
  set_bits(top_->launch, kCtaWarps, 6, 1);
  set_bits(top_->launch, kStartPc, 32, 0x2000u + 8u * index);
  set_bits(top_->launch, kMask, 32, 0x80000000u | index);
  set_bits(top_->launch, kRegBase, 10, 0);
  set_bits(top_->launch, kRegCount, 9, 0);
}

std::vector<bool> RegisterTest::run_timeline(const Timeline &timeline) {
  std::vector<bool> irq;
  for (int step = 0; step < timeline.cycles; ++step) {
    if (step == timeline.launch) set_failed_launch(timeline.launch_index);
    const bool selected = timeline.access > 0 && (step == timeline.access - 1 || step == timeline.access);
    top_->apb_psel = selected;
    top_->apb_penable = step == timeline.access;
    top_->apb_pwrite = 1;
    top_->apb_paddr = static_cast<std::remove_reference_t<decltype(top_->apb_paddr)>>(timeline.addr);
    top_->apb_pwdata = timeline.data;
    top_->apb_pstrb = 0xF;
    top_->clk = 0;
    top_->eval();
    if (step == timeline.launch && !top_->launch_ready) fail("launch %u not accepted in its cycle", timeline.launch_index);
    if (step == timeline.access && (!top_->apb_pready || top_->apb_pslverr))
      fail("write of %03x: pready %d pslverr %d in its access cycle", timeline.addr, top_->apb_pready, top_->apb_pslverr);
    irq.push_back(top_->irq);
    tick();
    top_->launch_valid = 0;
  }
  top_->apb_psel = 0;
  top_->apb_penable = 0;
  return irq;
}

void RegisterTest::fill_queue() {
  for (uint32_t index = 0; index < 32; ++index) failed_launch(index);
  for (int wait = 0; wait < 20; ++wait) tick();
  expect(ORW_ERRQ_STATUS, 0x13Fu, 32u, "queue filled with 32 records");
  expect(ORW_ERRQ_LOST, 0xFFFFFFFFu, 0, "queue filled with 32 records");
}

void RegisterTest::drain_queue() {
  write(ORW_ERRQ_STATUS, ORW_ERRQ_STATUS_OVERFLOW);
  for (int pops = 0; pops < 40 && (read(ORW_ERRQ_STATUS) & 0x3Fu); ++pops) write(ORW_ERRQ_POP, 0);
  expect(ORW_ERRQ_STATUS, 0x13Fu, 0, "drained queue");
}

// The cycle in which a record reaches the queue is taken from irq, which is high from the next cycle on. The
// result counts cycles from the launch handshake, or is -1.
int RegisterTest::measure_arrival(uint32_t ctrl, const char *what) {
  write(ORW_CTRL, ctrl);
  if (top_->irq) fail("%s: irq is high before the launch", what);
  Timeline timeline;
  timeline.launch = 2;
  timeline.launch_index = 90;
  const std::vector<bool> irq = run_timeline(timeline);
  int rise = -1;
  for (int step = 0; step < static_cast<int>(irq.size()) && rise < 0; ++step)
    if (irq[step]) rise = step;
  if (rise < 0) {
    fail("%s: irq never rose after a failed launch", what);
    return -1;
  }
  if (rise <= timeline.launch) fail("%s: irq rose in cycle %d, before the launch of cycle %d was taken", what, rise, timeline.launch);
  for (int step = rise; step < static_cast<int>(irq.size()); ++step) {
    if (!irq[step]) {
      fail("%s: irq fell in cycle %d without an access", what, step);
      break;
    }
  }
  write(ORW_CTRL, ORW_CTRL_RFC_EN);
  return rise - 1 - timeline.launch;
}

void RegisterTest::reset_values() {
  for (const auto &reg : kRwRegisters) expect(reg.addr, 0xFFFFFFFFu, reg.reset, "reset value");
  for (uint32_t addr : {ORW_ERRQ_STATUS, ORW_ERRQ_LOST, ORW_ERRQ_INFO, ORW_ERRQ_PC, ORW_ERRQ_MASK})
    expect(addr, 0xFFFFFFFFu, 0, "reset value");
  for (uint32_t addr = ORW_CNT_ISSUED_P0; addr <= ORW_CNT_TRAPS; addr += 4) expect(addr, 0xFFFFFFFFu, 0, "reset value");
  const uint64_t before = cycle_ - release_cycle_;
  const uint32_t cycles = read(ORW_CNT_CYCLES);
  const uint64_t after = cycle_ - release_cycle_;
  if (cycles < before || cycles > after) fail("CYCLES reads %u, %llu to %llu cycles after reset", cycles,
                                              static_cast<unsigned long long>(before), static_cast<unsigned long long>(after));
  if (top_->irq) fail("irq is high after reset");
}

void RegisterTest::read_write() {
  for (const auto &reg : kRwRegisters) {
    for (uint32_t pattern : {0xFFFFFFFFu, 0xA5A5A5A5u, 0x5A5A5A5Au, 0x00000000u}) {
      write(reg.addr, pattern);
      expect(reg.addr, reg.fields, pattern, "read-back");
    }
    write(reg.addr, reg.reset);
    expect(reg.addr, 0xFFFFFFFFu, reg.reset, "restored value");
  }
  write(ORW_CTRL, ORW_CTRL_RFC_EN | ORW_CTRL_ICACHE_INV);
  expect(ORW_CTRL, ORW_CTRL_ICACHE_INV, 0, "ICACHE_INV reads 0");
  write(ORW_CTRL, ORW_CTRL_RFC_EN);
}

void RegisterTest::slave_errors() {
  for (uint32_t addr : kUnmapped) {
    if (!access(false, addr).error) fail("read of unmapped %03x gave no PSLVERR", addr);
    if (!access(true, addr, 0xFFFFFFFFu).error) fail("write to unmapped %03x gave no PSLVERR", addr);
  }
  for (uint32_t addr : kReadOnly) {
    const uint32_t before = read(addr);
    if (!access(true, addr, ~before).error) fail("write to read-only %03x gave no PSLVERR", addr);
    if (addr != ORW_CNT_CYCLES && addr != ORW_CNT_BANK_READS && read(addr) != before)
      fail("write to read-only %03x changed it", addr);
  }
  for (uint32_t addr : kWriteOnly)
    if (!access(false, addr).error) fail("read of write-only %03x gave no PSLVERR", addr);

  // partial strobes change nothing
  for (uint32_t strobe : {0x0u, 0x1u, 0x3u, 0x7u, 0xEu, 0x8u}) {
    if (!access(true, ORW_QUANTUM, 0x00001234u, strobe).error) fail("write with pstrb %x gave no PSLVERR", strobe);
    expect(ORW_QUANTUM, 0xFFFFFFFFu, 0x400u, "QUANTUM after a partial-strobe write");
    if (!access(true, ORW_CTRL, 0, strobe).error) fail("CTRL write with pstrb %x gave no PSLVERR", strobe);
    expect(ORW_CTRL, 0xFFFFFFFFu, ORW_CTRL_RFC_EN, "CTRL after a partial-strobe write");
  }
  if (!access(true, ORW_COUNTER_CLEAR, 0, 0x3).error) fail("COUNTER_CLEAR with pstrb 3 gave no PSLVERR");
  if (read(ORW_CNT_CYCLES) < 100) fail("COUNTER_CLEAR with a partial strobe cleared the counters");
}

void RegisterTest::error_queue() {
  // more records than the queue holds
  write(ORW_CTRL, ORW_CTRL_RFC_EN);
  for (uint32_t index = 0; index < kLaunchErrors; ++index) failed_launch(index);
  for (int wait = 0; wait < 20; ++wait) tick();
  expect(ORW_ERRQ_STATUS, 0x13Fu, ORW_ERRQ_STATUS_OVERFLOW | 32u, "full queue with overflow");
  expect(ORW_ERRQ_LOST, 0xFFFFFFFFu, kLaunchErrors - 32, "records lost");
  expect(ORW_CNT_TRAPS, 0xFFFFFFFFu, 0, "TRAPS does not count launch errors");
  for (uint32_t index = 0; index < 48; index += 7) {
    if (!(top_->warp_free >> index & 1u)) fail("warp slot %u is not free after a failed launch", index);
  }

  // interrupt enables
  if (top_->irq) fail("irq is high with both enables clear");
  write(ORW_CTRL, ORW_CTRL_RFC_EN | ORW_CTRL_IRQ_EN_NOT_EMPTY);
  if (!top_->irq) fail("irq is low with IRQ_EN_NOT_EMPTY set and records queued");
  write(ORW_CTRL, ORW_CTRL_RFC_EN | ORW_CTRL_IRQ_EN_OVERFLOW);
  if (!top_->irq) fail("irq is low with IRQ_EN_OVERFLOW set and the overflow bit set");

  // the count field is read-only, and only a write of 1 to bit 8 clears
  if (access(true, ORW_ERRQ_STATUS, 0x3Fu).error) fail("ERRQ_STATUS write returned PSLVERR");
  expect(ORW_ERRQ_STATUS, 0x13Fu, ORW_ERRQ_STATUS_OVERFLOW | 32u, "status after writing the count field");
  if (!access(true, ORW_ERRQ_STATUS, ORW_ERRQ_STATUS_OVERFLOW, 0x3).error) fail("partial-strobe W1C gave no PSLVERR");
  expect(ORW_ERRQ_STATUS, 0x13Fu, ORW_ERRQ_STATUS_OVERFLOW | 32u, "status after a partial-strobe W1C");
  write(ORW_ERRQ_STATUS, ORW_ERRQ_STATUS_OVERFLOW);
  expect(ORW_ERRQ_STATUS, 0x13Fu, 32u, "status after W1C");
  expect(ORW_ERRQ_LOST, 0xFFFFFFFFu, 0, "ERRQ_LOST after W1C");
  if (top_->irq) fail("irq is high with only IRQ_EN_OVERFLOW set after the overflow bit was cleared");

  // a read of ERRQ_POP is an error and removes nothing
  access(false, ORW_ERRQ_POP);
  expect(ORW_ERRQ_STATUS, 0x3Fu, 32u, "count after a read of ERRQ_POP");

  // records in arrival order, popped one by one
  write(ORW_CTRL, ORW_CTRL_RFC_EN | ORW_CTRL_IRQ_EN_NOT_EMPTY);
  for (uint32_t index = 0; index < 32; ++index) {
    const uint32_t info = (index % 48) | (ORW_CAUSE_LAUNCH_ERROR << 8) | ((0x500u + index) << 16);
    expect(ORW_ERRQ_INFO, 0xFFFF0F3Fu, info, "head record INFO");
    expect(ORW_ERRQ_PC, 0xFFFFFFFFu, 0x2000u + 8u * index, "head record PC");
    expect(ORW_ERRQ_MASK, 0xFFFFFFFFu, 0x80000000u | index, "head record MASK");
    if (!top_->irq) fail("irq is low with %u records queued", 32 - index);
    if (access(true, ORW_ERRQ_POP, 0xDEADu).error) fail("ERRQ_POP write returned PSLVERR");
    expect(ORW_ERRQ_STATUS, 0x13Fu, 31u - index, "count after a pop");
  }
  if (top_->irq) fail("irq is high with an empty queue");
  for (uint32_t addr : {ORW_ERRQ_INFO, ORW_ERRQ_PC, ORW_ERRQ_MASK}) expect(addr, 0xFFFFFFFFu, 0, "empty head record");
  write(ORW_ERRQ_POP, 0);
  expect(ORW_ERRQ_STATUS, 0x13Fu, 0, "pop on an empty queue");

  // a pop or a clear meets a record arriving at a full queue. The arrival cycle of a record is not
  // specified, so the launch is swept across the access and only the accounting is checked.
  for (uint32_t offset = 0; offset < 8; ++offset) {
    const bool pop = offset % 2;
    for (uint32_t index = 0; index < 32; ++index) failed_launch(index);
    for (int wait = 0; wait < 20; ++wait) tick();
    const uint32_t held_before = read(ORW_ERRQ_STATUS);
    for (uint32_t step = 0; step < 6; ++step) {
      top_->apb_psel = step < 2;
      top_->apb_penable = step == 1;
      top_->apb_pwrite = 1;
      top_->apb_paddr = static_cast<std::remove_reference_t<decltype(top_->apb_paddr)>>(pop ? ORW_ERRQ_POP : ORW_ERRQ_STATUS);
      top_->apb_pwdata = ORW_ERRQ_STATUS_OVERFLOW;
      top_->apb_pstrb = 0xF;
      if (step == offset / 2) set_failed_launch(200 + offset);
      tick();
      top_->launch_valid = 0;
    }
    top_->apb_psel = 0;
    top_->apb_penable = 0;
    for (int wait = 0; wait < 20; ++wait) tick();
    const uint32_t status = read(ORW_ERRQ_STATUS);
    const uint32_t held = status & 0x3Fu;
    const uint32_t lost = read(ORW_ERRQ_LOST);
    const bool overflow = status & ORW_ERRQ_STATUS_OVERFLOW;
    if (held_before != 32) fail("offset %u: status %08x before the sweep, expected 32 records", offset, held_before);
    if (overflow != (lost != 0)) fail("offset %u: overflow bit %d with ERRQ_LOST %u", offset, overflow, lost);
    if (pop && held + lost != 32) fail("offset %u: pop with an arrival leaves %u held and %u lost", offset, held, lost);
    if (!pop && (held != 32 || lost > 1))
      fail("offset %u: clear with an arrival leaves %u held and %u lost", offset, held, lost);
    write(ORW_ERRQ_STATUS, ORW_ERRQ_STATUS_OVERFLOW);
    for (int pops = 0; pops < 40 && (read(ORW_ERRQ_STATUS) & 0x3Fu); ++pops) write(ORW_ERRQ_POP, 0);
  }
  write(ORW_CTRL, ORW_CTRL_RFC_EN);
}

void RegisterTest::counter_clear() {
  for (int wait = 0; wait < 50; ++wait) tick();
  if (read(ORW_CNT_CYCLES) < 50) fail("CYCLES did not advance");
  write(ORW_COUNTER_CLEAR, 0);
  const uint32_t cycles = read(ORW_CNT_CYCLES);
  if (cycles > 3) fail("CYCLES reads %u two cycles after COUNTER_CLEAR", cycles);
  for (uint32_t addr = ORW_CNT_ISSUED_P0; addr <= ORW_CNT_TRAPS; addr += 4)
    expect(addr, 0xFFFFFFFFu, 0, "counter after COUNTER_CLEAR");
}

// The arrival cycle of a launch-error record is not specified, so it is measured through irq. The overflow clear
// is swept across the same cycle to confirm the measurement, because its outcome there is specified as well.
void RegisterTest::queue_pop() {
  const int empty_arrival = measure_arrival(ORW_CTRL_RFC_EN | ORW_CTRL_IRQ_EN_NOT_EMPTY, "empty queue");
  drain_queue();
  fill_queue();
  const int full_arrival = measure_arrival(ORW_CTRL_RFC_EN | ORW_CTRL_IRQ_EN_OVERFLOW, "full queue");
  expect(ORW_ERRQ_STATUS, 0x13Fu, ORW_ERRQ_STATUS_OVERFLOW | 32u, "record lost at a full queue");
  expect(ORW_ERRQ_LOST, 0xFFFFFFFFu, 1, "record lost at a full queue");
  drain_queue();
  std::printf("record arrival: %d cycles after the launch cycle at an empty queue, %d at a full queue\n", empty_arrival,
              full_arrival);
  if (full_arrival < 0) return;

  // pop swept across the arrival
  constexpr int kLaunchStep = 4;
  const int arrival = kLaunchStep + full_arrival;
  for (int offset = -3; offset <= 3; ++offset) {
    const bool kept = offset <= 0;
    const uint32_t index = 100u + static_cast<uint32_t>(offset + 3);
    fill_queue();
    write(ORW_CTRL, ORW_CTRL_RFC_EN | ORW_CTRL_IRQ_EN_OVERFLOW);
    Timeline timeline;
    timeline.launch = kLaunchStep;
    timeline.launch_index = index;
    timeline.access = arrival + offset;
    timeline.addr = ORW_ERRQ_POP;
    const std::vector<bool> irq = run_timeline(timeline);
    for (int step = 0; step < static_cast<int>(irq.size()); ++step) {
      const bool high = !kept && step > arrival;
      if (irq[step] != high) {
        fail("pop at arrival %+d: irq %d in cycle %d of the run, arrival in cycle %d", offset, static_cast<int>(irq[step]),
             step, arrival);
        break;
      }
    }
    const uint32_t status = read(ORW_ERRQ_STATUS);
    const uint32_t lost = read(ORW_ERRQ_LOST);
    std::printf("pop at arrival %+d: %u held, %u lost, overflow %u\n", offset, status & 0x3Fu, lost, status >> 8 & 1u);
    if ((status & 0x13Fu) != (kept ? 32u : ORW_ERRQ_STATUS_OVERFLOW | 31u) || lost != (kept ? 0u : 1u))
      fail("pop at arrival %+d: status %08x and ERRQ_LOST %u, expected %u held, %u lost", offset, status, lost,
           kept ? 32u : 31u, kept ? 0u : 1u);

    // the kept record is the tail
    if (kept && (status & 0x3Fu) == 32u) {
      for (int pops = 0; pops < 31; ++pops) write(ORW_ERRQ_POP, 0);
      expect(ORW_ERRQ_PC, 0xFFFFFFFFu, 0x2000u + 8u * index, "record kept by the pop");
    }
    write(ORW_CTRL, ORW_CTRL_RFC_EN);
    drain_queue();
  }

  // overflow clear swept across the arrival
  for (int offset = -1; offset <= 1; ++offset) {
    const bool counted = offset <= 0;
    fill_queue();
    Timeline timeline;
    timeline.launch = kLaunchStep;
    timeline.launch_index = 110;
    timeline.access = arrival + offset;
    timeline.addr = ORW_ERRQ_STATUS;
    timeline.data = ORW_ERRQ_STATUS_OVERFLOW;
    run_timeline(timeline);
    const uint32_t status = read(ORW_ERRQ_STATUS);
    const uint32_t lost = read(ORW_ERRQ_LOST);
    std::printf("clear at arrival %+d: %u held, %u lost, overflow %u\n", offset, status & 0x3Fu, lost, status >> 8 & 1u);
    if ((status & 0x13Fu) != (counted ? ORW_ERRQ_STATUS_OVERFLOW | 32u : 32u) || lost != (counted ? 1u : 0u))
      fail("clear at arrival %+d: status %08x and ERRQ_LOST %u, expected overflow %d and %u lost", offset, status, lost,
           counted, counted ? 1u : 0u);
    drain_queue();
  }
}

// irq falls in the cycle after the access cycle that empties the queue, as after a CTRL write that
// clears the enable
void RegisterTest::pop_irq() {
  struct Case {
    uint32_t records;
    uint32_t addr;
    uint32_t data;
    bool falls;
    const char *what;
  };
  constexpr Case kCases[] = {
      {1, ORW_ERRQ_POP, 0, true, "pop of the last record"},
      {2, ORW_ERRQ_POP, 0, false, "pop with a record left"},
      {1, ORW_CTRL, ORW_CTRL_RFC_EN, true, "CTRL write clearing IRQ_EN_NOT_EMPTY"},
  };
  constexpr int kAccessStep = 3;
  for (const Case &item : kCases) {
    write(ORW_CTRL, ORW_CTRL_RFC_EN | ORW_CTRL_IRQ_EN_NOT_EMPTY);
    for (uint32_t index = 0; index < item.records; ++index) failed_launch(index);
    for (int wait = 0; wait < 20; ++wait) tick();
    expect(ORW_ERRQ_STATUS, 0x13Fu, item.records, item.what);
    Timeline timeline;
    timeline.access = kAccessStep;
    timeline.addr = item.addr;
    timeline.data = item.data;
    timeline.cycles = 10;
    const std::vector<bool> irq = run_timeline(timeline);
    for (int step = 0; step < static_cast<int>(irq.size()); ++step) {
      const bool high = !item.falls || step <= kAccessStep;
      if (irq[step] != high) {
        fail("%s: irq %d in cycle %+d from the access cycle", item.what, static_cast<int>(irq[step]), step - kAccessStep);
        break;
      }
    }
    write(ORW_CTRL, ORW_CTRL_RFC_EN);
    drain_queue();
  }
}

int RegisterTest::run() {
  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
  reset();

  // a failed launch in the first cycle after reset, and its record
  if (first_launch_) {
    failed_launch(60);
    expect(ORW_ID, 0xFFFFFFFFu, 0x3000u | (half_rate_ ? ORW_ID_HALF_RATE : 0u), "ID");
    expect(ORW_ERRQ_STATUS, 0x13Fu, 1, "record of the launch in the first cycle");
    write(ORW_ERRQ_POP, 0);
    std::printf("first-cycle launch: %llu cycles\n", static_cast<unsigned long long>(cycle_));
    return failures_;
  }
  if (queue_pop_) {
    queue_pop();
    pop_irq();
    std::printf("queue pop: %llu cycles\n", static_cast<unsigned long long>(cycle_));
    return failures_;
  }
  const Access first = access(false, ORW_ID);
  if (first.error || first.data != (0x3000u | (half_rate_ ? 1u : 0u)))
    fail("ID read in the first cycle after reset gave %08x, error %d", first.data, first.error);

  reset_values();
  read_write();
  slave_errors();
  error_queue();
  counter_clear();

  // a reset clears records, overflow and counters
  for (uint32_t index = 0; index < 34; ++index) failed_launch(index);
  reset();
  expect(ORW_ERRQ_STATUS, 0xFFFFFFFFu, 0, "status after reset");
  expect(ORW_ERRQ_LOST, 0xFFFFFFFFu, 0, "ERRQ_LOST after reset");
  expect(ORW_ERRQ_INFO, 0xFFFFFFFFu, 0, "head record after reset");
  std::printf("register block: %llu cycles\n", static_cast<unsigned long long>(cycle_));
  return failures_;
}

}  // namespace

int run_register_test(Vorw_top *top, bool half_rate, bool first_launch) {
  return RegisterTest(top, half_rate, first_launch).run();
}

int run_queue_pop_test(Vorw_top *top, bool half_rate) {
  return RegisterTest(top, half_rate, false, true).run();
}

}  // namespace orw
