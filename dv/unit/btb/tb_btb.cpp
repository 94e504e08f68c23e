// Main BTB unit testbench

#include <array>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include <verilated.h>

#include "Vtb_btb.h"
#include "chj_units.h"
#include "tb_bits.h"
#include "tb_main.h"

using tbbits::Bits;
using tbbits::drive;
using tbbits::sample;

namespace {

constexpr int kEntryW = 70;
constexpr int kHitW = 49;
constexpr int kWayMetaW = 10;
constexpr int kRespW = chj::kBtbWays * kHitW + chj::kBtbWays * kWayMetaW + 5;
constexpr uint64_t kTargetMask = (uint64_t{1} << 38) - 1;

struct Config {
  double p_lookup = 0.5;
  double p_write = 0.3;
  int keys = 8;
  int low_sets = 4;       // distinct low nine window bits among the keys
  double p_key_tag = 0.7; // a written entry carries its key's tag
  double p_key_ctx = 0.85;
  int slot_values = 16;   // slots drawn from 0 to slot_values - 1
  double p_valid = 0.85;
  double p_full_row = 0.5;
  double p_start_zero = 0.5;
  bool modes = false;
  bool bank_switch = false;
  double p_reset = 0.0;
  uint64_t lookups = 20000;
};

// One lookup key: a window of a thread, in a mode and a context
struct Key {
  uint64_t window = 0;
  uint8_t tid = 0;
  uint8_t mode = chj::kModeShared;
  chj::Context ctx;
  uint16_t set() const { return chj::BtbSet(window << 4, tid, mode); }
  uint32_t tag() const { return chj::BtbTag(window << 4); }
};

struct Covers {
  std::array<uint64_t, chj::kBtbWays + 1> kept{};
  uint64_t lookups = 0;
  uint64_t dropped = 0;
  uint64_t jalr = 0;
  uint64_t end_not_jalr = 0;
  uint64_t bank_switches = 0;
  uint64_t after_reset = 0;
  uint64_t resets = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, const std::string& test, uint64_t seed)
      : context_(context), top_(std::make_unique<Vtb_btb>(context, "tb_btb")), rng_(seed), test_(test) {
    configure();
  }

  uint64_t max_cycles = 200000;
  uint64_t cycle = 0;
  bool failed = false;
  std::string failure;
  Covers covers;
  Config config;

  bool fail(const std::string& why) {
    if (!failed) {
      failed = true;
      failure = "cycle " + std::to_string(cycle) + ": " + why;
    }
    return false;
  }

  // Reset, check the struct widths and fill every set of the keys
  bool start() {
    top_->rst_n = 0;
    idle_inputs();
    for (int i = 0; i < 4; i++) tick();
    top_->rst_n = 1;
    if (top_->o_width_entry != kEntryW) return fail("btb_entry_t width");
    if (top_->o_width_resp != kRespW) return fail("btb_resp_t width");
    make_keys();
    printf("btb: filling the sets of %d keys\n", config.keys);
    for (const Key& key : keys_) {
      write_row(key, 0xF);
      if (!step_checked()) return false;
    }
    return true;
  }

  bool run() {
    printf("btb: %" PRIu64 " lookups\n", config.lookups);
    while (covers.lookups < config.lookups) {
      if (cycle >= max_cycles) return fail("cycle watchdog expired");
      if (config.p_reset > 0 && chance(config.p_reset)) {
        if (!reset_pulse()) return false;
        continue;
      }
      double draw = uniform();
      if (draw < config.p_lookup || (after_reset_ && draw < 1.0)) {
        lookup(pick_key());
        if (after_reset_) covers.after_reset++;
      } else if (draw < config.p_lookup + config.p_write) {
        write_row(pick_key(), chance(config.p_full_row) ? 0xF : random_mask());
      }
      after_reset_ = false;
      if (!step_checked()) return false;
      if ((covers.lookups % 5000) == 0 && pending_ && covers.lookups > 0) {
        printf("btb: %" PRIu64 " lookups at cycle %" PRIu64 "\n", covers.lookups, cycle);
      }
    }
    return step_checked();
  }

  void dump() const {
    printf("  last key: set %u tag %05x ctx %02x pc %010" PRIx64 "\n", last_key_.set(), last_key_.tag(),
           last_key_.ctx.Packed(), last_pc_);
    const chj::Btb::Row& row = shadow_[last_key_.set()];
    for (int w = 0; w < chj::kBtbWays; w++) {
      const chj::BtbEntry& e = row[w];
      printf("  way %d: valid %d tag %05x ctx %02x slot %u rvc %d type %u target %010" PRIx64 "\n", w, e.valid,
             e.tag, e.ctx.Packed(), e.slot, e.rvc, e.type, e.target);
    }
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_btb> top_;
  std::mt19937_64 rng_;
  std::string test_;
  std::vector<Key> keys_;
  std::array<chj::Btb::Row, chj::kBtbSets> shadow_{};
  bool pending_ = false;
  bool after_reset_ = false;
  chj::BtbResponse expected_{};
  Key last_key_;
  uint64_t last_pc_ = 0;
  int last_bank_ = -1;

  void configure() {
    if (test_ == "duplicates") {
      config.slot_values = 3;
      config.p_key_tag = 0.9;
      config.p_key_ctx = 0.95;
    } else if (test_ == "full_sets") {
      config.p_valid = 1.0;
      config.p_key_tag = 0.95;
      config.p_key_ctx = 1.0;
      config.p_full_row = 0.9;
      config.slot_values = 8;
    } else if (test_ == "bank_switch") {
      config.p_lookup = 0.9;
      config.p_write = 0.08;
      config.bank_switch = true;
      config.keys = 16;
    } else if (test_ == "idle_gaps") {
      config.p_lookup = 0.2;
      config.p_write = 0.1;
      config.lookups = 5000;
    } else if (test_ == "modes") {
      config.modes = true;
      config.keys = 12;
    } else if (test_ == "reset_mid") {
      config.p_reset = 0.003;
    }
  }

  bool chance(double p) { return uniform() < p; }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  uint64_t below(uint64_t n) { return rng_() % n; }
  uint8_t random_mask() { return uint8_t(1 + below(15)); }

  void make_keys() {
    std::vector<uint64_t> low;
    for (int i = 0; i < config.low_sets; i++) low.push_back(below(512));
    keys_.clear();
    for (int k = 0; k < config.keys; k++) {
      Key key;
      uint64_t upper = rng_() & ((uint64_t{1} << 25) - 1);
      key.window = (upper << 9) | low[k % config.low_sets];
      if (config.bank_switch) {
        // Spread the keys over the four banks of set bits 9:8
        key.window = (key.window & ~uint64_t{0x300}) | (uint64_t(k % 4) << 8);
      }
      key.tid = uint8_t(below(2));
      key.mode = config.modes ? uint8_t(below(3)) : uint8_t(chj::kModeShared);
      if (key.mode == chj::kModeSingle) key.tid = 0;
      key.ctx.tid = key.tid;
      key.ctx.priv = uint8_t(below(4));
      key.ctx.cid = uint8_t(below(8));
      keys_.push_back(key);
    }
  }

  const Key& pick_key() {
    if (config.bank_switch && last_bank_ >= 0) {
      // Prefer a key in another bank than the last lookup
      for (int tries = 0; tries < 8; tries++) {
        const Key& key = keys_[below(keys_.size())];
        if ((key.set() >> 8) != last_bank_) return key;
      }
    }
    return keys_[below(keys_.size())];
  }

  chj::BtbEntry random_entry(const Key& key) {
    chj::BtbEntry e;
    e.valid = chance(config.p_valid);
    e.tag = chance(config.p_key_tag) ? key.tag() : keys_[below(keys_.size())].tag() ^ uint32_t(below(2));
    if (chance(config.p_key_ctx)) {
      e.ctx = key.ctx;
    } else {
      e.ctx.tid = uint8_t(below(2));
      e.ctx.priv = uint8_t(below(4));
      e.ctx.cid = uint8_t(below(8));
    }
    e.slot = uint8_t(below(config.slot_values));
    e.rvc = chance(0.5);
    e.type = uint8_t(below(7));
    e.target = rng_() & kTargetMask;
    return e;
  }

  static void put_entry(Bits& bits, int way, const chj::BtbEntry& e) {
    tbbits::Writer w(bits, (way + 1) * kEntryW);
    w.put(1, e.valid);
    w.put(17, e.tag);
    w.put(6, e.ctx.Packed());
    w.put(4, e.slot);
    w.put(1, e.rvc);
    w.put(3, e.type);
    w.put(38, e.target);
  }

  void idle_inputs() {
    top_->i_req_valid = 0;
    top_->i_req_tid = 0;
    top_->i_req_ctx = 0;
    top_->i_req_pc = 0;
    top_->i_req_mode = 0;
    top_->i_wr_we = 0;
    top_->i_wr_set = 0;
    Bits data(chj::kBtbWays * kEntryW);
    drive(top_->i_wr_data, data);
  }

  // Drive a write of the key's set, taken into the shadow at once because it is visible to a
  // lookup in the next cycle
  void write_row(const Key& key, uint8_t mask) {
    Bits data(chj::kBtbWays * kEntryW);
    data.randomize(rng_);
    chj::Btb::Row& row = shadow_[key.set()];
    for (int w = 0; w < chj::kBtbWays; w++) {
      if ((mask >> w) & 1) {
        row[w] = random_entry(key);
        put_entry(data, w, row[w]);
      }
    }
    top_->i_wr_we = mask;
    top_->i_wr_set = key.set();
    drive(top_->i_wr_data, data);
  }

  void lookup(const Key& key) {
    uint8_t start = chance(config.p_start_zero) ? 0 : uint8_t(below(16));
    uint64_t pc = (key.window << 4) | start;
    top_->i_req_valid = 1;
    top_->i_req_tid = key.tid;
    top_->i_req_ctx = key.ctx.Packed();
    top_->i_req_pc = pc;
    top_->i_req_mode = key.mode;
    expected_ = chj::Btb::Respond(shadow_[key.set()], pc, key.ctx);
    pending_ = true;
    last_key_ = key;
    last_pc_ = pc;
    int bank = key.set() >> 8;
    if (last_bank_ >= 0 && bank != last_bank_) covers.bank_switches++;
    last_bank_ = bank;
    covers.lookups++;
  }

  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle++;
  }

  // Clock one cycle, then check the response of a lookup issued in it
  bool step_checked() {
    bool check = pending_;
    chj::BtbResponse expect = expected_;
    tick();
    pending_ = false;
    idle_inputs();
    top_->clk = 0;
    top_->eval();
    if (context_->gotError()) return fail("design assertion failed");
    return check ? compare(expect) : check_idle();
  }

  bool reset_pulse() {
    covers.resets++;
    top_->rst_n = 0;
    idle_inputs();
    int length = 1 + int(below(3));
    for (int i = 0; i < length; i++) tick();
    top_->rst_n = 1;
    pending_ = false;
    after_reset_ = true;
    return true;
  }

  // Read one response field group from the port bits
  struct Seen {
    std::array<chj::BtbHit, chj::kBtbWays> hits{};
    std::array<chj::BtbWayMeta, chj::kBtbWays> ways{};
    bool jalr_valid = false;
    uint8_t jalr_slot = 0;
  };

  Seen read_response() const {
    Bits bits = sample(top_->o_resp, kRespW);
    tbbits::Reader r(bits, kRespW);
    Seen seen;
    for (int p = chj::kBtbWays - 1; p >= 0; p--) {
      chj::BtbHit& h = seen.hits[p];
      h.valid = r.take(1);
      h.way = uint8_t(r.take(2));
      h.slot = uint8_t(r.take(4));
      h.rvc = r.take(1);
      h.type = uint8_t(r.take(3));
      h.target = r.take(38);
    }
    for (int w = chj::kBtbWays - 1; w >= 0; w--) {
      chj::BtbWayMeta& m = seen.ways[w];
      m.valid = r.take(1);
      m.hit = r.take(1);
      m.slot = uint8_t(r.take(4));
      m.rvc = r.take(1);
      m.type = uint8_t(r.take(3));
    }
    seen.jalr_valid = r.take(1);
    seen.jalr_slot = uint8_t(r.take(4));
    return seen;
  }

  static bool taken_type(uint8_t type) {
    return type == chj::kBrJal || type == chj::kBrJalr || type == chj::kBrCall || type == chj::kBrRet ||
           type == chj::kBrIcall;
  }

  bool compare(const chj::BtbResponse& expect) {
    Seen seen = read_response();
    char buf[256];
    for (int w = 0; w < chj::kBtbWays; w++) {
      const chj::BtbWayMeta& e = expect.ways[w];
      const chj::BtbWayMeta& s = seen.ways[w];
      if (e.valid != s.valid || e.hit != s.hit || e.slot != s.slot || e.rvc != s.rvc || e.type != s.type) {
        snprintf(buf, sizeof buf, "way %d summary expected valid %d hit %d slot %u rvc %d type %u, seen %d %d %u %d %u",
                 w, e.valid, e.hit, e.slot, e.rvc, e.type, s.valid, s.hit, s.slot, s.rvc, s.type);
        return fail(buf);
      }
    }
    int kept = 0;
    for (int p = 0; p < chj::kBtbWays; p++) {
      const chj::BtbHit& e = expect.hits[p];
      const chj::BtbHit& s = seen.hits[p];
      if (e.valid) kept++;
      if (e.valid != s.valid || e.way != s.way || e.slot != s.slot || e.rvc != s.rvc || e.type != s.type ||
          e.target != s.target) {
        snprintf(buf, sizeof buf,
                 "position %d expected valid %d way %u slot %u rvc %d type %u target %010" PRIx64
                 ", seen %d %u %u %d %u %010" PRIx64,
                 p, e.valid, e.way, e.slot, e.rvc, e.type, e.target, s.valid, s.way, s.slot, s.rvc, s.type,
                 s.target);
        return fail(buf);
      }
    }

    // Take the first unconditional hit of the sorted order
    bool jalr_valid = false;
    uint8_t jalr_slot = 0;
    for (int p = 0; p < chj::kBtbWays; p++) {
      if (expect.hits[p].valid && taken_type(expect.hits[p].type)) {
        jalr_valid = expect.hits[p].type == chj::kBrJalr || expect.hits[p].type == chj::kBrIcall;
        jalr_slot = expect.hits[p].slot;
        if (!jalr_valid) covers.end_not_jalr++;
        break;
      }
    }
    if (jalr_valid != seen.jalr_valid || jalr_slot != seen.jalr_slot) {
      snprintf(buf, sizeof buf, "jalr candidate expected %d slot %u, seen %d slot %u", jalr_valid, jalr_slot,
               seen.jalr_valid, seen.jalr_slot);
      return fail(buf);
    }

    // Count the kept hits and the hits dropped behind a lower way of the same slot
    int hits = 0;
    for (int w = 0; w < chj::kBtbWays; w++) {
      const chj::BtbEntry& e = shadow_[last_key_.set()][w];
      if (expect.ways[w].hit && e.slot >= (last_pc_ & 0xF)) hits++;
    }
    covers.kept[kept]++;
    covers.dropped += uint64_t(hits - kept);
    covers.jalr += jalr_valid;
    return true;
  }

  // Without a lookup in the last cycle no way hits and no position is valid
  bool check_idle() {
    Seen seen = read_response();
    for (int w = 0; w < chj::kBtbWays; w++) {
      if (seen.ways[w].valid || seen.ways[w].hit) return fail("way summary valid without a lookup");
      if (seen.hits[w].valid) return fail("sorted hit without a lookup");
    }
    if (seen.jalr_valid) return fail("jalr candidate without a lookup");
    return true;
  }
};

struct TestEntry {
  const char* name;
  uint64_t max_cycles;
};

const TestEntry kTests[] = {
    {"random", 100000},    {"duplicates", 100000}, {"full_sets", 100000},
    {"bank_switch", 100000}, {"idle_gaps", 100000}, {"modes", 100000},
    {"reset_mid", 100000}, {"random_init", 100000},
};

bool require(Bench& b, bool reached, const char* what) {
  if (reached) return true;
  return b.fail(std::string("cover point not reached: ") + what);
}

}  // namespace

int main(int argc, char** argv) {
  auto run = [](Bench& bench, const TestEntry&) { return bench.start() && bench.run(); };
  auto report = [](Bench& bench, const TestEntry& entry, uint64_t seed, bool ok) {
    const Covers& c = bench.covers;
    printf("btb: %s seed %" PRIu64 " cycles %" PRIu64 ", %" PRIu64 " lookups, kept 0/1/2/3/4: %" PRIu64 "/%" PRIu64
           "/%" PRIu64 "/%" PRIu64 "/%" PRIu64 ", %" PRIu64 " dropped, %" PRIu64 " jalr, %" PRIu64
           " other ends, %" PRIu64 " bank switches, %" PRIu64 " resets\n",
           entry.name, seed, bench.cycle, c.lookups, c.kept[0], c.kept[1], c.kept[2], c.kept[3], c.kept[4],
           c.dropped, c.jalr, c.end_not_jalr, c.bank_switches, c.resets);
    if (!ok) return false;
    std::string name = entry.name;
    bool covered = require(bench, c.kept[1] > 0 && c.kept[2] > 0 && c.jalr > 0, "one and two kept hits, a jalr");
    if (name == "duplicates") {
      // Three slot values allow three kept hits at most
      covered = covered && require(bench, c.kept[3] > 0, "three kept hits");
    } else if (name != "idle_gaps" && name != "modes" && name != "bank_switch") {
      covered = covered && require(bench, c.kept[3] > 0 && c.kept[4] > 0, "three and four kept hits");
    }
    if (name == "duplicates" || name == "full_sets") {
      covered = covered && require(bench, c.dropped > 0, "a hit dropped behind a lower way");
    }
    if (name == "bank_switch") covered = covered && require(bench, c.bank_switches > 1000, "bank switches");
    if (name == "reset_mid") covered = covered && require(bench, c.resets > 0 && c.after_reset > 0, "resets");
    return covered;
  };
  auto dump = [](Bench& bench) { bench.dump(); };
  return chj_tb::run_test<Bench>("btb", kTests, argc, argv, run, report, dump);
}
