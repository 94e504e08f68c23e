// Verilated top-level wrapper
#include "chj_dut.h"

#include <type_traits>

#include "Vchj_bpu_top.h"
#include "verilated.h"
#include "verilated_fst_c.h"
#if VM_COVERAGE
#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated_cov.h"
#endif

namespace chj {
namespace {

// Widths of the lane fields, as declared in the package
constexpr int kTidW = 1;
constexpr int kFsnW = 16;
constexpr int kSlotW = 4;
constexpr int kTypeW = 3;
constexpr int kPcW = 38;
constexpr int kXlen = 64;
constexpr int kImmW = 12;
constexpr int kSizeW = 2;

uint64_t Mask(int width) { return width >= 64 ? ~0ULL : (1ULL << width) - 1; }

// Write a field into a signal of up to 64 bits
template <typename T>
void PutBits(T& signal, int lsb, int width, uint64_t value) {
  static_assert(std::is_integral<T>::value, "scalar signal expected");
  uint64_t bits = static_cast<uint64_t>(signal);
  bits &= ~(Mask(width) << lsb);
  bits |= (value & Mask(width)) << lsb;
  signal = static_cast<T>(bits);
}

// Write a field into a wide signal, one 32-bit word at a time
template <std::size_t N>
void PutBits(VlWide<N>& signal, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t word_mask = 1U << (bit % 32);
    if ((value >> i) & 1U) {
      signal[bit / 32] |= word_mask;
    } else {
      signal[bit / 32] &= ~word_mask;
    }
  }
}

template <typename T>
uint64_t GetBits(const T& signal, int width) {
  static_assert(std::is_integral<T>::value, "scalar signal expected");
  return static_cast<uint64_t>(signal) & Mask(width);
}

}  // namespace

Dut::Dut(const std::vector<std::string>& args, const std::string& trace_path)
    : context_(new VerilatedContext) {
  std::vector<const char*> argv;
  argv.push_back("chj_harness");
  for (const std::string& arg : args) argv.push_back(arg.c_str());
  context_->commandArgs(static_cast<int>(argv.size()), argv.data());
  if (!trace_path.empty()) context_->traceEverOn(true);
  top_.reset(new Vchj_bpu_top(context_.get(), "top"));
  if (!trace_path.empty()) {
    trace_.reset(new VerilatedFstC);
    top_->trace(trace_.get(), 99);
    trace_->open(trace_path.c_str());
  }
  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
}

Dut::~Dut() { Finish(); }

void Dut::Finish() {
  if (finished_) return;
  finished_ = true;
  if (trace_) {
    trace_->close();
    trace_.reset();
  }
  if (top_) top_->final();
#if VM_COVERAGE
  // Write the run's coverage where make coverage collects it
  if (const char* dir = std::getenv("CHJ_COVERAGE_DIR")) {
    context_->coveragep()->write(std::string(dir) + "/harness_" + std::to_string(getpid()) + ".dat");
  }
#endif
}

void Dut::Dump() {
  if (trace_) trace_->dump(time_);
}

void Dut::Apply(const PortsIn& in) {
  Vchj_bpu_top& t = *top_;
  t.clk = 0;
  t.rst_n = in.rst_n;

  // Fetch handshake and stall hints
  t.i_fetch_ready = in.fetch_ready;
  t.i_icache_stall = 0;
  for (int th = 0; th < kThreads; ++th) PutBits(t.i_icache_stall, th, 1, in.icache_stall[th]);

  // Predecode redirect
  t.i_pd_redirect_valid = in.pd_redirect.valid;
  t.i_pd_redirect_tid = in.pd_redirect.tid & Mask(kTidW);
  t.i_pd_redirect_fsn = in.pd_redirect.fsn;
  t.i_pd_redirect_slot = in.pd_redirect.slot & Mask(kSlotW);
  t.i_pd_redirect_type = in.pd_redirect.type & Mask(kTypeW);
  t.i_pd_redirect_rvc = in.pd_redirect.rvc;
  t.i_pd_redirect_taken = in.pd_redirect.taken;
  t.i_pd_redirect_pc = in.pd_redirect.pc & Mask(kPcW);

  // Execute redirect
  t.i_ex_redirect_valid = in.ex_redirect.valid;
  t.i_ex_redirect_kind = in.ex_redirect.kind & 3U;
  t.i_ex_redirect_tid = in.ex_redirect.tid & Mask(kTidW);
  t.i_ex_redirect_fsn = in.ex_redirect.fsn;
  t.i_ex_redirect_slot = in.ex_redirect.slot & Mask(kSlotW);
  t.i_ex_redirect_type = in.ex_redirect.type & Mask(kTypeW);
  t.i_ex_redirect_rvc = in.ex_redirect.rvc;
  t.i_ex_redirect_taken = in.ex_redirect.taken;
  t.i_ex_redirect_pc = in.ex_redirect.pc & Mask(kPcW);
  t.i_ex_redirect_priv = in.ex_redirect.priv & 3U;
  t.i_ex_redirect_asid = in.ex_redirect.asid;

  // Retire lanes, lane i at bits [i*W +: W]
  for (int lane = 0; lane < kRetireLanes; ++lane) {
    const RetireIn& r = in.retire[lane];
    PutBits(t.i_retire_valid, lane, 1, r.valid);
    PutBits(t.i_retire_tid, lane * kTidW, kTidW, r.tid);
    PutBits(t.i_retire_fsn, lane * kFsnW, kFsnW, r.fsn);
    PutBits(t.i_retire_slot, lane * kSlotW, kSlotW, r.slot);
    PutBits(t.i_retire_type, lane * kTypeW, kTypeW, r.type);
    PutBits(t.i_retire_rvc, lane, 1, r.rvc);
    PutBits(t.i_retire_taken, lane, 1, r.taken);
    PutBits(t.i_retire_target, lane * kPcW, kPcW, r.target);
    PutBits(t.i_retire_block_end, lane, 1, r.block_end);
  }

  // Snoop lanes
  for (int lane = 0; lane < kSnoopLanes; ++lane) {
    const SnoopIn& s = in.snoop[lane];
    PutBits(t.i_snoop_valid, lane, 1, s.valid);
    PutBits(t.i_snoop_tid, lane * kTidW, kTidW, s.tid);
    PutBits(t.i_snoop_fsn, lane * kFsnW, kFsnW, s.fsn);
    PutBits(t.i_snoop_pc, lane * kPcW, kPcW, s.pc);
    PutBits(t.i_snoop_addr, lane * kXlen, kXlen, s.addr);
    PutBits(t.i_snoop_imm, lane * kImmW, kImmW, s.imm);
    PutBits(t.i_snoop_size, lane * kSizeW, kSizeW, s.size);
    PutBits(t.i_snoop_value, lane * kXlen, kXlen, s.value);
  }

  // Pre-computation load port
  t.i_pcl_req_ready = in.pcl_req_ready;
  t.i_pcl_rsp_valid = in.pcl_rsp_valid;
  t.i_pcl_rsp_tag = in.pcl_rsp_tag & 0xFU;
  t.i_pcl_rsp_status = in.pcl_rsp_status & 1U;
  t.i_pcl_rsp_data = in.pcl_rsp_data;

  // APB
  t.i_psel = in.psel;
  t.i_penable = in.penable;
  t.i_pwrite = in.pwrite;
  t.i_paddr = in.paddr & 0xFFFU;
  t.i_pwdata = in.pwdata;
  t.i_pstrb = in.pstrb & 0xFU;

  t.eval();
  Dump();
}

PortsOut Dut::Read() const {
  const Vchj_bpu_top& t = *top_;
  PortsOut out;
  out.fetch.valid = GetBits(t.o_fetch_valid, 1);
  out.fetch.tid = static_cast<uint8_t>(GetBits(t.o_fetch_tid, kTidW));
  out.fetch.fsn = static_cast<uint16_t>(GetBits(t.o_fetch_fsn, kFsnW));
  out.fetch.pc = GetBits(t.o_fetch_pc, kPcW);
  out.fetch.len = static_cast<uint8_t>(GetBits(t.o_fetch_len, 5));
  out.fetch.taken = GetBits(t.o_fetch_taken, 1);
  out.fetch.end_slot = static_cast<uint8_t>(GetBits(t.o_fetch_end_slot, kSlotW));
  out.fetch.end_type = static_cast<uint8_t>(GetBits(t.o_fetch_end_type, kTypeW));
  out.fetch.next_pc = GetBits(t.o_fetch_next_pc, kPcW);
  out.pcl_req.valid = GetBits(t.o_pcl_req_valid, 1);
  out.pcl_req.tag = static_cast<uint8_t>(GetBits(t.o_pcl_req_tag, 4));
  out.pcl_req.tid = static_cast<uint8_t>(GetBits(t.o_pcl_req_tid, kTidW));
  out.pcl_req.priv = static_cast<uint8_t>(GetBits(t.o_pcl_req_priv, 2));
  out.pcl_req.asid = static_cast<uint16_t>(GetBits(t.o_pcl_req_asid, 16));
  out.pcl_req.addr = GetBits(t.o_pcl_req_addr, 61);
  out.prdata = static_cast<uint32_t>(GetBits(t.o_prdata, 32));
  out.pready = GetBits(t.o_pready, 1);
  out.pslverr = GetBits(t.o_pslverr, 1);
  return out;
}

// Keep the simulation time at ten units a cycle, so that an assertion message names the rising
// edge at the end of harness cycle (time - 5) / 10
void Dut::Tick() {
  time_ += 5;
  context_->time(time_);
  top_->clk = 1;
  top_->eval();
  Dump();
  time_ += 5;
  context_->time(time_);
  top_->clk = 0;
  top_->eval();
}

}  // namespace chj
