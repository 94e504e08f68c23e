// Pre-computation cover points of a top-level run
#include "chj_pce_watch.h"

#include <sstream>
#include <stdexcept>

#include "chj_model.h"
#include "chj_reg_map.h"

namespace chj {

namespace {

const char* const kCoverNames[] = {"wait",         "wait_empty",     "dep_alias",     "stride_alias",
                                   "pbt_alias",    "learn_requests", "learn_pushed",  "learn_filtered",
                                   "lane1_filtered", "learn_dropped", "read_snoops_dropped", "read_learn_dropped",
                                   "read_launch_dropped", "read_learn_filtered"};

// Counters whose reads are counted when they return a value other than 0
constexpr std::pair<int, const char*> kReadCovers[] = {{kCntSnoopsDropped, "read_snoops_dropped"},
                                                       {kCntLearnDropped, "read_learn_dropped"},
                                                       {kCntLaunchDropped, "read_launch_dropped"},
                                                       {kCntLearnFiltered, "read_learn_filtered"}};

}  // namespace

void PceWatch::Require(const std::string& text) {
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    if (item.empty()) continue;
    const size_t equal = item.find('=');
    const std::string name = item.substr(0, equal);
    bool known = false;
    for (const char* cover : kCoverNames) known = known || name == cover;
    if (!known || equal == std::string::npos) throw std::invalid_argument("--cover: unknown item " + item);
    minimum_[name] = std::stoull(item.substr(equal + 1));
  }
}

void PceWatch::Before(const BpuModel& model) {
  mode_ = model.mode();
  cycle_ = model.cycle();
  for (int t = 0; t < kThreads; ++t) waits_before_[t] = model.counter(t, kCntPceWait);
}

void PceWatch::After(const BpuModel& model, const PortsIn& in, const PortsOut& out) {
  if (!in.rst_n) {
    empty_wait_end_[0] = empty_wait_end_[1] = -1;
    return;
  }
  const Correspondence& corr = model.correspondence();

  // Count completed counter reads that return a value the model also gives, other than 0
  if (in.psel && in.penable && !in.pwrite && out.pready && !out.pslverr && out.prdata != 0) {
    for (const auto& [index, name] : kReadCovers) {
      const uint16_t addr = in.paddr & 0xFFF;
      if (addr == CounterOffset(0, index) || addr == CounterOffset(1, index)) ++counts_[name];
    }
  }

  // Count the learning requests of the model by outcome
  for (const Event& event : model.events()) {
    if (event.kind != EventKind::kLearnRequest) continue;
    ++counts_["learn_requests"];
    if (event.reason == DropReason::kFiltered) {
      ++counts_["learn_filtered"];
      if (event.forwarded) ++counts_["lane1_filtered"];
    } else if (event.reason == DropReason::kQueueFull) {
      ++counts_["learn_dropped"];
    } else {
      ++counts_["learn_pushed"];
    }
  }

  // Check that a wait emptied in its squash cycle c has ended by the end of c+1
  for (int t = 0; t < kThreads; ++t) {
    if (empty_wait_end_[t] == static_cast<int64_t>(cycle_)) {
      if (corr.waiting(t) && failure_.empty()) {
        failure_ = "thread " + std::to_string(t) + " still waits after cycle " + std::to_string(cycle_) +
                   ", one cycle after a wait squash whose chains all ended in its squash cycle";
      }
      empty_wait_end_[t] = -1;
    }
    if (model.counter(t, kCntPceWait) != waits_before_[t] && corr.waiting(t)) {
      ++counts_["wait"];
      if (corr.wait_mask(t) == 0) {
        ++counts_["wait_empty"];
        empty_wait_end_[t] = static_cast<int64_t>(cycle_ + 1);
      }
    }
  }
  if (mode_ != kModePart) return;

  // Count launch reads that meet the link or stride entry of a producer one dropped bit away
  for (const SnoopRec& rec : model.dependence().launch()) {
    if (!rec.valid) continue;
    const DepRow& row = model.dependence().ReadSet(DepSet(rec.hash, rec.tid, mode_));
    for (const DepLink& link : row) {
      if (link.valid && link.ctx == rec.ctx && (link.ptag ^ DepTag(rec.hash)) == 1) {
        ++counts_["dep_alias"];
        break;
      }
    }
    const PrecomputeEngine::StrideEntry& stride = model.pce().stride(StrideIndex(rec.hash, rec.tid, mode_));
    if (stride.valid && stride.ctx == rec.ctx && (stride.tag ^ StrideTag(rec.hash)) == 1) ++counts_["stride_alias"];
  }

  // Count jalr blocks sent while their PBT entry holds the jalr one dropped bit away
  const FetchOut& fetch = out.fetch;
  if (fetch.valid && in.fetch_ready && IsIndirectJump(fetch.end_type)) {
    const uint8_t tid = fetch.tid & 1;
    const uint16_t hash = DepHash(WindowPc(PcWindow(fetch.pc), fetch.end_slot));
    const PbtEntry& entry = corr.pbt(PbtIndex(hash, tid, mode_));
    if (entry.valid && entry.ctx == model.context(tid) && (entry.tag ^ PbtTag(hash)) == 1) ++counts_["pbt_alias"];
  }
}

std::string PceWatch::Report(std::string* error) const {
  std::ostringstream line;
  line << "cover:";
  for (const char* name : kCoverNames) {
    const auto it = counts_.find(name);
    line << " " << name << " " << (it == counts_.end() ? 0 : it->second);
  }
  for (const auto& [name, minimum] : minimum_) {
    const auto it = counts_.find(name);
    const uint64_t count = it == counts_.end() ? 0 : it->second;
    if (count < minimum && error != nullptr) {
      *error += (error->empty() ? "" : ", ") + name + " " + std::to_string(count) + " below " + std::to_string(minimum);
    }
  }
  return line.str();
}

}  // namespace chj
