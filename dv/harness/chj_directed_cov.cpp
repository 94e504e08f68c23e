// Coverage closure tests of the top-level harness
#include "chj_directed_cov.h"

#include <random>

#include "chj_model_types.h"
#include "chj_ports.h"

namespace chj {
namespace {

constexpr uint8_t kReservedType = 7;

// Random stimulus whose taken jumps inside a block retire with the reserved branch type 7, so
// that training stores type-7 BTB entries and the s2 walk meets them
class ReservedTypeStimulus : public Stimulus {
 public:
  ReservedTypeStimulus(const StimKnobs& knobs, uint64_t seed) : inner_(knobs, seed), rng_(seed ^ 0x7777) {}

  void drive(uint64_t cycle, const PortsOut& prev, PortsIn& in) override {
    inner_.drive(cycle, prev, in);
    if (!in.rst_n) return;

    // Retype some of this cycle's taken jump records
    for (RetireIn& rec : in.retire) {
      if (!rec.valid || rec.block_end || !rec.taken || rec.type != kBrJal) continue;
      if (std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < 0.5) {
        rec.type = kReservedType;
        ++retyped_;
      }
    }
  }

  void observe(uint64_t cycle, const PortsIn& in, const PortsOut& out) override { inner_.observe(cycle, in, out); }
  bool done() const override { return inner_.done() && retyped_ >= kMinRetyped; }
  std::string summary() const override { return inner_.summary() + ", type-7 records " + std::to_string(retyped_); }

 private:
  static constexpr uint64_t kMinRetyped = 200;
  RandomStimulus inner_;
  std::mt19937_64 rng_;
  uint64_t retyped_ = 0;
};

}  // namespace

std::vector<std::string> CoverageTestNames() { return {"chain_scrub", "btb_type7"}; }

bool CoverageKnobs(const std::string& test, StimKnobs& k) {
  k = StimKnobs();
  k.name = test;
  if (test == "chain_scrub") {
    // Chains whose requests are never accepted outlive three quarters of the FSN range, so the
    // wraparound scrub aborts them without any redirect
    k.fetch_ready = 1.0;
    k.retire_lane = 0.9;
    k.branch_density = 0.05;
    k.snoop_sites = 0.3;
    k.snoop_junk = 0.0;
    k.pcl_ready = 0.0;
    k.pcl_junk = 0.0;
    k.first_cycle_access = false;
    k.target_blocks = 66000;
    return true;
  }
  return false;
}

std::unique_ptr<Stimulus> MakeCoverageStimulus(const std::string& test, uint64_t seed) {
  if (test == "btb_type7") {
    StimKnobs k;
    k.name = test;
    k.fetch_ready = 0.9;
    k.branch_density = 0.2;
    k.end_branch = 0.2;
    k.mispredict_rate = 0.01;
    k.target_blocks = 6000;
    return std::make_unique<ReservedTypeStimulus>(k, seed);
  }
  return nullptr;
}

}  // namespace chj
