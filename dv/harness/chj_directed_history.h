// History isolation scenarios
#pragma once

// chj_directed_stim.cpp includes this file inside its namespace after the sequence scenarios,
// because the scenarios here use its core model and helpers.

constexpr uint8_t kSupervisor = 1;

// Privilege and ASID of a tenant as the core sends them
struct Tenant {
  uint8_t priv = kUser;
  uint16_t asid = 0;
};

constexpr Tenant kTenantB{kSupervisor, 9};

// Three tenants A: both fields, the ASID alone and the privilege alone differ from B's
constexpr std::array<Tenant, 3> kTenantsA{{{kUser, 1}, {kSupervisor, 1}, {kUser, 9}}};

// The switch of thread 0 from tenant A back to tenant B
enum class Switch {
  kStart,           // start redirect
  kMispredict,      // execute mispredict at a block of A that carries B's context
  kOlderExecute,    // execute mispredict into B at a young block, then one at an older A block
  kOlderPredecode,  // the same with the older redirect on the predecode port
  kOlderMarked,     // B's own blocks: into A at a young block, back to B at an older one, then
                    // a mispredict at a still older B block, marked by both clears
};

const char* SwitchName(Switch kind) {
  switch (kind) {
    case Switch::kStart:
      return "start";
    case Switch::kMispredict:
      return "mispredict";
    case Switch::kOlderExecute:
      return "older execute";
    case Switch::kOlderPredecode:
      return "older predecode";
    case Switch::kOlderMarked:
      return "older marked";
  }
  return "?";
}

// Tenant B runs a loop whose indirect call at K calls M1 to M4 in turn, each method returning to
// K + 2, where a jal goes back to K, so ITTAGE learns from the path history which method comes
// next. Tenant A then runs jals that leave the path history B's loop has after method m, and
// thread 0 switches back to B at K in one of the ways above. B's first prediction at K must be
// the same whatever A ran. Each variant steers towards a different method if the histories
// crossed the switch, which the scenario confirms from the model's ITTAGE. B's loop retires
// nothing after its training, so that the entries of K stay the same over the variants.
class TenantHistoryScenario : public SequenceScenario {
 public:
  TenantHistoryScenario(const std::string& name, uint8_t mode, std::vector<Switch> kinds, uint64_t seed,
                        const BpuModel& model)
      : SequenceScenario(name, seed, model), mode_(mode), kinds_(std::move(kinds)) {
    core_.retire_latency = 10;
    core_.redirect_latency = 4 + rng_() % 3;
    PlaceLoop();

    if (mode != kModeSingle) Mode(mode);
    Then("start B at K", [this]() {
      StartB();
      training_ = true;
      return true;
    });
    Then("B learns its calls", [this]() {
      if (k_seen_ < 300 || k_seen_ - k_last_miss_ < 150) return false;
      b_ctx_ = model_.context(0);
      training_ = false;
      return true;
    }, 80000);

    // Run each switch with a baseline A that leaves no path history, then the four steering As
    int tenant = static_cast<int>(rng_() % kTenantsA.size());
    for (size_t k = 0; k < kinds_.size(); ++k) {
      std::array<int, 4> order{{0, 1, 2, 3}};
      std::shuffle(order.begin(), order.end(), rng_);
      RunVariant(k, -1, tenant++ % kTenantsA.size());
      for (int m : order) RunVariant(k, m, tenant++ % kTenantsA.size());
    }
    Do("confirm the steering", [this]() { ConfirmSteering(); });
  }

 protected:
  static constexpr uint64_t kRegionWindows = 96;
  static constexpr uint64_t kRegionsPerSets = 10;
  static constexpr int kMethods = 4;

  struct Variant {
    size_t kind = 0;
    int method = -1;  // A's path history is the one after this method, -1 for none
    int tenant = 0;
    uint64_t region = 0;
    uint64_t entry = 0;
    uint64_t straight = 0;  // first window of straight code
    uint64_t steer_phr = 0;
    bool steer_valid = false;
    uint64_t steer_target = 0;
    bool clear_seen = false;
    FetchOut first;
  };

  uint64_t K() const { return Pc(loop_, kslot_); }
  uint64_t Method(int m) const { return Pc(loop_ + 1 + m, mslot_[m]); }

  // Path bits of B's call to method m, its return, and the jal at K + 2
  uint8_t CallBits(int m) const { return static_cast<uint8_t>((kslot_ ^ mslot_[m]) & 3); }
  uint8_t ReturnBits(int m) const { return static_cast<uint8_t>((mslot_[m] ^ (kslot_ + 2)) & 3); }
  static constexpr uint8_t kJalBits = 2;

  // Slot of a redirect to K whose path bits are the jal's
  uint8_t RedirectSlot() {
    return static_cast<uint8_t>(((kslot_ ^ kJalBits) & 3) + 4 * (1 + rng_() % 3));
  }

  void PlaceLoop() {
    loop_ = 0x61000 + (rng_() % 0x40) * 0x400 + rng_() % 0x300;
    kslot_ = static_cast<uint8_t>(2 * (rng_() % 2));
    std::array<uint8_t, kMethods> low{{0, 1, 2, 3}};
    std::shuffle(low.begin(), low.end(), rng_);
    for (int m = 0; m < kMethods; ++m) mslot_[m] = static_cast<uint8_t>(low[m] + 4 * (rng_() % 3));
    Program& p = core_.thread(0).program;
    for (int m = 0; m < kMethods; ++m) p.Add(Method(m), kBrRet, K() + kInstr);
    p.Add(K() + kInstr, kBrJal, K());
    p.rule = [this](uint64_t pc, Branch& b) {
      if (pc != K()) return false;
      b.type = kBrIcall;
      b.target = Method(static_cast<int>(calls_++ % kMethods));
      return true;
    };
  }

  // Chain of jals whose path bits are the given ones, from a region of its own, then straight
  // code at even slots
  Variant PlaceChain(const std::vector<uint8_t>& bits) {
    // Keep every region out of the BTB sets of B's loop
    Variant v;
    v.region = loop_ + 16 + kRegionWindows * (regions_ % kRegionsPerSets) + kBtbSets * (regions_ / kRegionsPerSets);
    ++regions_;
    uint8_t parity = 0;
    for (uint8_t b : bits) parity ^= b;
    uint8_t slot = static_cast<uint8_t>(parity & 1);
    v.entry = Pc(v.region, slot);
    Program& p = core_.thread(0).program;
    for (size_t j = 0; j < bits.size(); ++j) {
      const uint8_t target = static_cast<uint8_t>(slot ^ bits[j]);
      p.Add(Pc(v.region + j, slot), kBrJal, Pc(v.region + j + 1, target));
      slot = target;
    }
    v.straight = v.region + bits.size();
    return v;
  }

  void StartB() {
    core_.Start(0, K(), kTenantB.priv, kTenantB.asid);
    calls_ = 0;
  }

  void RunVariant(size_t kind_index, int method, int tenant) {
    const Switch kind = kinds_[kind_index];

    // A's jals: the whole loop's last four path bits for a start, the first three where the
    // redirect to K adds the fourth
    std::vector<uint8_t> bits;
    if (method >= 0) bits = {kJalBits, CallBits(method), ReturnBits(method)};
    if (method >= 0 && kind == Switch::kStart) bits.push_back(kJalBits);
    Variant v = PlaceChain(bits);
    v.kind = kind_index;
    v.method = method;
    v.tenant = tenant;
    const size_t index = variants_.size();
    variants_.push_back(v);
    const Tenant a = kind == Switch::kOlderMarked ? kTenantB : kTenantsA[tenant];
    const std::string label = std::string(SwitchName(kind)) + " variant " + std::to_string(index);

    Then("start the jals for " + label, [this, index, a]() {
      current_ = index;
      straight_seen_ = 0;
      core_.thread(0).hold_retire = false;
      core_.Start(0, variants_[index].entry, a.priv, a.asid);
      return true;
    });
    Then("the jals run", [this]() { return straight_seen_ >= 4; }, 4000);

    switch (kind) {
      case Switch::kStart:
        Do("start B", [this, index]() {
          Steer(index, model_.hist(0).state.phr);
          StartB();
          Arm();
        });
        break;
      case Switch::kMispredict:
        Do("mispredict into B", [this, index]() {
          const FetchOut f = Held(0);
          Steer(index, (model_.ftq_entry(0, f.fsn).ckpt.hist.phr << 2) | kJalBits);
          Inject(true, f.fsn, RedirectSlot(), K(), kTenantB);
          calls_ = 0;
          Arm();
        });
        break;
      case Switch::kOlderExecute:
      case Switch::kOlderPredecode:
        Do("hold retire", [this]() { core_.thread(0).hold_retire = true; });
        Then("three A blocks held", [this]() { return HeldCount() >= 3; });
        Do("younger mispredict into B", [this, index]() {
          older_ = Held(2);
          Steer(index, (model_.ftq_entry(0, older_.fsn).ckpt.hist.phr << 2) | kJalBits);
          const uint64_t elsewhere = Pc(variants_[index].region + kRegionWindows - 8, 0);
          Inject(true, Held(0).fsn, static_cast<uint8_t>(2 * (rng_() % 8)), elsewhere, kTenantB);
        });
        Wait(6 + rng_() % 6);
        Do("older mispredict into K", [this, kind]() {
          const Context now = model_.context(0);
          Check(now == b_ctx_, "thread 0 is not in B's context before the older redirect");
          Check(model_.ftq_entry(0, older_.fsn).meta.ctx != now,
                "the older block FSN " + std::to_string(older_.fsn) + " is not of A's context");
          Inject(kind == Switch::kOlderExecute, older_.fsn, RedirectSlot(), K(), kTenantB);
          calls_ = 0;
          Arm();
        });
        break;
      case Switch::kOlderMarked:
        Do("hold retire", [this]() { core_.thread(0).hold_retire = true; });
        Then("three B blocks held", [this]() { return HeldCount() >= 3; });
        Do("younger mispredict into A", [this, index, tenant]() {
          older_ = Held(2);
          middle_ = Held(1);
          const uint64_t elsewhere = Pc(variants_[index].region + 60, 0);
          Inject(true, Held(0).fsn, static_cast<uint8_t>(2 * (rng_() % 8)), elsewhere, kTenantsA[tenant]);
        });
        Wait(6 + rng_() % 6);
        Do("older mispredict back into B", [this, index]() {
          const uint64_t elsewhere = Pc(variants_[index].region + 78, 0);
          Inject(true, middle_.fsn, static_cast<uint8_t>(2 * (rng_() % 8)), elsewhere, kTenantB);
        });
        Wait(6 + rng_() % 6);
        Do("mispredict at the marked block into K", [this, index]() {
          const Context now = model_.context(0);
          const Ftq::Entry& entry = model_.ftq_entry(0, older_.fsn);
          Check(now == b_ctx_ && entry.meta.ctx == now && entry.clear_mark,
                "the oldest block FSN " + std::to_string(older_.fsn) + " is not a marked block of B's context");
          Steer(index, (entry.ckpt.hist.phr << 2) | kJalBits);
          Inject(index % 2 == 0, older_.fsn, RedirectSlot(), K(), kTenantB);
          calls_ = 0;
          Arm();
        });
        break;
    }
    Then("B's first block at K after the " + label, [this]() { return !armed_; }, 8000);
    Do("compare with the baseline", [this, index]() { Compare(index); });
  }

  // A block of A held by the core, youngest first, that starts at slot 0
  FetchOut Held(int from_youngest) const {
    const Core::Thread& t = core_.thread(0);
    int n = 0;
    for (auto it = t.blocks.rbegin(); it != t.blocks.rend(); ++it) {
      if (PcSlot(it->second.pc) != 0 || PcWindow(it->second.pc) < variants_[current_].straight) continue;
      if (n++ == from_youngest) return it->second;
    }
    Fail("core holds no block of A " + std::to_string(from_youngest) + " from the youngest");
  }

  int HeldCount() const {
    int n = 0;
    for (const auto& entry : core_.thread(0).blocks) {
      n += PcSlot(entry.second.pc) == 0 && PcWindow(entry.second.pc) >= variants_[current_].straight ? 1 : 0;
    }
    return n;
  }

  // Taken jal redirect at (fsn, slot) of thread 0 with B's context
  void Inject(bool execute, uint16_t fsn, uint8_t slot, uint64_t target, const Tenant& tenant) {
    Core::Injection injection;
    injection.valid = true;
    RedirectIn r;
    r.valid = true;
    r.kind = kRedirMispredict;
    r.tid = 0;
    r.fsn = fsn;
    r.slot = slot;
    r.type = kBrJal;
    r.taken = true;
    r.pc = target;
    if (execute) {
      r.priv = tenant.priv;
      r.asid = tenant.asid;
      injection.ex = r;
    } else {
      injection.pd = r;
    }
    core_.Inject(injection);
  }

  // Record what B would predict at K if A's path history crossed the switch
  void Steer(size_t index, uint64_t phr) {
    Variant& v = variants_[index];
    v.steer_phr = phr;
    const Ittage::Response response = Ittage::Respond(model_.ittage().Lookup(K(), 0, mode_, phr), b_ctx_);
    v.steer_valid = response.meta.provider_valid;
    v.steer_target = response.target;
    v.clear_seen = false;
    watching_clear_ = true;
  }

  void Arm() {
    armed_ = true;
    armed_transfers_ = 0;
  }

  void OnTransfer(const FetchOut& f) override {
    SequenceScenario::OnTransfer(f);
    if (f.tid != 0) return;
    if (training_ && f.pc == K()) {
      ++k_seen_;
      if (core_.thread(0).mispredicts != mispredicts_) k_last_miss_ = k_seen_;
      mispredicts_ = core_.thread(0).mispredicts;
    }
    if (!variants_.empty() && PcWindow(f.pc) >= variants_[current_].straight &&
        PcWindow(f.pc) < variants_[current_].region + kRegionWindows) {
      ++straight_seen_;
    }
    if (!armed_) return;
    if (++armed_transfers_ > 400) Fail("no block at K in 400 transfers after the switch");
    if (f.pc != K()) return;
    armed_ = false;
    variants_[current_].first = f;
  }

  // The switch's clear: the model presents the repair in the cycle after it takes the redirect
  void OnCycle(const PortsIn& in, const PortsOut& out) override {
    SequenceScenario::OnCycle(in, out);
    if (!watching_clear_ || variants_.empty()) return;
    const Repair& repair = model_.ftq().repair(0);
    if (!repair.valid || !repair.clear) return;
    const Switch kind = kinds_[variants_[current_].kind];
    const bool mispredict = repair.restore && repair.apply;
    bool expected = false;
    switch (kind) {
      case Switch::kStart:
        expected = !repair.apply;
        break;
      case Switch::kMispredict:
        expected = mispredict;
        break;
      case Switch::kOlderExecute:
      case Switch::kOlderPredecode:
      case Switch::kOlderMarked:
        // The younger redirects clear first, the oldest one is the one under test
        expected = mispredict && armed_;
        break;
    }
    if (expected) {
      variants_[current_].clear_seen = true;
      watching_clear_ = false;
    }
  }

  void Compare(size_t index) {
    Variant& v = variants_[index];
    ++checks_;
    Check(v.clear_seen, std::string("the model cleared no history at the ") + SwitchName(kinds_[v.kind]) +
                            " of variant " + std::to_string(index));
    Check(v.first.pc == K(), "variant " + std::to_string(index) + " has no block at K");
    if (v.method < 0) {
      baseline_[v.kind] = v.first;
      return;
    }
    const FetchOut& base = baseline_[v.kind];
    FetchOut seen = v.first;
    seen.fsn = base.fsn;
    Check(SamePayload(seen, base), std::string("B's first block at K after the ") + SwitchName(kinds_[v.kind]) +
                                       " depends on the jals before it: after the path history of method " +
                                       std::to_string(v.method + 1) + " it is " + Describe(v.first) +
                                       ", after no jals " + Describe(base));
  }

  // Each steering variant would have chosen the method after its own, four targets in all
  void ConfirmSteering() {
    for (size_t k = 0; k < kinds_.size(); ++k) {
      std::vector<uint64_t> targets;
      for (const Variant& v : variants_) {
        if (v.kind != k || v.method < 0) continue;
        const uint64_t next = Method((v.method + 1) % kMethods);
        Check(v.steer_valid && v.steer_target == next,
              std::string("The path history ") + Hex(v.steer_phr & 0xFF) + " at the " + SwitchName(kinds_[k]) +
                  " would not steer B to " + Hex(next) + " (provider " + std::to_string(v.steer_valid) + ", target " +
                  Hex(v.steer_target) + ")");
        targets.push_back(v.steer_target);
        ++steered_;
      }
      std::sort(targets.begin(), targets.end());
      Check(std::unique(targets.begin(), targets.end()) == targets.end(), "steering targets repeat");
    }
    confirmed_ = true;
  }

  std::string Details() const override {
    std::ostringstream s;
    s << SequenceScenario::Details() << ", mode " << int(mode_) << ", K " << Hex(K()) << ", B learned after "
      << k_seen_ << " calls";
    for (size_t k = 0; k < kinds_.size(); ++k) {
      int clears = 0;
      int runs = 0;
      for (const Variant& v : variants_) {
        if (v.kind != k || !(v.first.pc == K())) continue;
        ++runs;
        clears += v.clear_seen ? 1 : 0;
      }
      s << ", " << SwitchName(kinds_[k]) << " runs " << runs << " clears " << clears << " first target "
        << Hex(baseline_[k].next_pc);
    }
    s << ", steering variants confirmed " << (confirmed_ ? steered_ : 0);
    return s.str();
  }

 private:
  uint8_t mode_;
  std::vector<Switch> kinds_;
  uint64_t loop_ = 0;
  uint8_t kslot_ = 0;
  std::array<uint8_t, kMethods> mslot_{};
  uint64_t calls_ = 0;
  uint64_t regions_ = 0;
  Context b_ctx_;

  bool training_ = false;
  uint64_t k_seen_ = 0;
  uint64_t k_last_miss_ = 0;
  uint64_t mispredicts_ = 0;

  std::vector<Variant> variants_;
  std::array<FetchOut, 8> baseline_{};
  size_t current_ = 0;
  uint64_t straight_seen_ = 0;
  FetchOut older_;
  FetchOut middle_;
  bool armed_ = false;
  uint64_t armed_transfers_ = 0;
  bool watching_clear_ = false;
  int steered_ = 0;
  bool confirmed_ = false;
};

// Tenant A fills the whole 512-bit global history buffer, wrapping it, and thread 0 then switches
// to tenant B. A clear that left A's bits in the buffer would fold them out of B's TAGE windows
// as B pushes its first branches, so B's first predictions would change with A. B's conditional
// at the loop head is taken three times in four, counted from each switch, and TAGE learns the
// not-taken one from the history that B has built since the clear. The baseline A pushes zeros
// over the whole buffer, as the last A before B's training did, and the other two push ones and
// alternate bits. The scenario confirms from the model that their bits would have reached B's
// folds and that a TAGE entry gave the not-taken prediction. The single-thread version switches
// with a start, the shared one with an execute mispredict.
class FoldLeakScenario : public SequenceScenario {
 public:
  FoldLeakScenario(const std::string& name, uint8_t mode, uint64_t seed, const BpuModel& model)
      : SequenceScenario(name, seed, model), mode_(mode), by_mispredict_(mode != kModeSingle) {
    core_.retire_latency = 10;
    const uint64_t base = 0x83000 + (rng_() % 0x40) * 0x400 + rng_() % 0x100;
    loop_b_ = base;
    loops_a_ = {base + 0x40, base + 0x80, base + 0xC0};
    Program& p = core_.thread(0).program;
    p.Add(Pc(loop_b_, 10), kBrJal, Pc(loop_b_, 0));
    p.rule = [this](uint64_t pc, Branch& b) {
      if (pc != Pc(loop_b_, 2)) return false;
      b.type = kBrCond;
      b.target = Pc(loop_b_, 8);
      b.taken = b_iterations_++ % 4 != 3;
      return true;
    };

    // A0 pushes zeros, A1 ones and A2 a zero and a one per iteration. A first-taken conditional
    // is taken once, so that the BTB holds it, and never again.
    p.Add(Pc(loops_a_[1], 2), kBrCond, Pc(loops_a_[1], 8), true);
    p.Add(Pc(loops_a_[2], 4), kBrCond, Pc(loops_a_[2], 8), true);
    for (uint64_t loop : loops_a_) p.Add(Pc(loop, 10), kBrJal, Pc(loop, 0));
    first_taken_ = {Pc(loops_a_[0], 2), Pc(loops_a_[2], 2)};
    program_rule_ = p.rule;
    p.rule = [this](uint64_t pc, Branch& b) {
      const int which = pc == first_taken_[0] ? 0 : (pc == first_taken_[1] ? 1 : -1);
      if (which < 0) return program_rule_(pc, b);
      b.type = kBrCond;
      b.target = Pc(PcWindow(pc), 6);
      b.taken = !taken_once_[which];
      taken_once_[which] = true;
      return true;
    };

    // Train every A, leaving zeros in the whole buffer last, then B from each clear
    if (mode != kModeSingle) Mode(mode);
    RunA(1, 600, "train A1");
    RunA(2, 350, "train A2");
    RunA(0, 600, "train A0");
    Then("B learns its first branches after a clear", [this]() { return TrainRound(); }, 200000);

    std::array<int, 2> order{{1, 2}};
    std::shuffle(order.begin(), order.end(), rng_);
    for (int a : {0, order[0], order[1], 0}) {
      RunA(a, 560 / kBitsPerIteration[a], "run A" + std::to_string(a));
      SwitchToB(a);
    }
    Do("confirm the leak", [this]() {
      Check(leaks_ >= 2 && !runs_.front().leak && !runs_.back().leak, "A's bits would reach B's folds after only " + std::to_string(leaks_) + " switches");
      Check(tage_decided_ == static_cast<int>(runs_.size()),
            "a TAGE entry gave B's first not-taken prediction after only " + std::to_string(tage_decided_) + " of " +
                std::to_string(runs_.size()) + " switches");
    });
  }

 protected:
  static constexpr size_t kObserved = 12;
  static constexpr uint64_t kLearnIterations = 8;
  static constexpr std::array<uint64_t, 3> kBitsPerIteration{{1, 1, 2}};

  struct Run {
    int tenant_a = 0;
    std::vector<FetchOut> blocks;
    bool leak = false;
  };

  // Start A on its loop and run it for the given number of iterations
  void RunA(int a, uint64_t iterations, const std::string& what) {
    Then(what, [this, a]() {
      core_.thread(0).hold_retire = false;
      core_.Start(0, Pc(loops_a_[a], 0), kUser, 1);
      current_a_ = a;
      a_iterations_ = 0;
      return true;
    });
    Then(what + " for " + std::to_string(iterations) + " iterations",
         [this, iterations]() { return a_iterations_ >= iterations; }, 40000);
  }

  void StartB() {
    core_.Start(0, Pc(loop_b_, 0), kTenantB.priv, kTenantB.asid);
    b_iterations_ = 0;
  }

  // One round of B from a clear, until two rounds in a row run their first iterations unmispredicted
  bool TrainRound() {
    if (!round_started_) {
      StartB();
      round_started_ = true;
      round_missed_ = false;
      round_end_ = 0;
      ++rounds_;
      return false;
    }
    if (b_iterations_ < 2 * kLearnIterations) return false;
    if (round_end_ == 0) round_end_ = now_ + 3 * core_.retire_latency;
    if (now_ < round_end_) return false;
    clean_rounds_ = round_missed_ ? 0 : clean_rounds_ + 1;
    round_started_ = false;
    if (rounds_ > 40) Fail("B still mispredicts its first branches after 40 rounds");
    return clean_rounds_ >= 2;
  }

  // Switch from A to B with retire held, so that B's tables stay as they are
  void SwitchToB(int a) {
    Do("switch from A" + std::to_string(a) + " to B", [this, a]() {
      Core::Thread& t = core_.thread(0);
      t.hold_retire = true;
      runs_.push_back(Run());
      runs_.back().tenant_a = a;
      snapshot_wanted_ = true;
      if (by_mispredict_) {
        if (t.blocks.empty()) Fail("the core holds no block of A to redirect");
        const FetchOut f = t.blocks.rbegin()->second;
        Core::Injection injection;
        injection.valid = true;
        injection.ex.valid = true;
        injection.ex.kind = kRedirMispredict;
        injection.ex.fsn = f.fsn;
        injection.ex.slot = PcSlot(f.pc);
        injection.ex.type = kBrJal;
        injection.ex.taken = true;
        injection.ex.pc = Pc(loop_b_, 0);
        injection.ex.priv = kTenantB.priv;
        injection.ex.asid = kTenantB.asid;
        core_.Inject(injection);
        b_iterations_ = 0;
      } else {
        StartB();
      }
      recording_ = true;
    });
    Then("B's first blocks after A" + std::to_string(a), [this]() { return !recording_; }, 4000);
    Do("compare B's first blocks", [this]() { Compare(); });
  }

  void OnTransfer(const FetchOut& f) override {
    SequenceScenario::OnTransfer(f);
    if (f.tid != 0) return;
    if (f.pc == Pc(loops_a_[current_a_], 0)) ++a_iterations_;
    if (round_started_ && b_iterations_ <= kLearnIterations && core_.thread(0).mispredicts != mispredicts_) {
      round_missed_ = true;
    }
    mispredicts_ = core_.thread(0).mispredicts;
    if (!recording_ || PcWindow(f.pc) != loop_b_) return;
    Run& run = runs_.back();
    run.blocks.push_back(f);

    // The first not-taken prediction of the loop head must come from a TAGE provider
    if (f.pc == Pc(loop_b_, 0) && f.end_slot == 10 && !tage_seen_) {
      const TageSlotMeta& meta = model_.ftq_entry(0, f.fsn).meta.tage.slot[0];
      tage_seen_ = true;
      if (meta.provider_valid && (meta.provider_ctr >> 2) == 0) ++tage_decided_;
    }
    if (run.blocks.size() >= kObserved) {
      recording_ = false;
      tage_seen_ = false;
    }
  }

  // Keep the history of the cycle that takes the switch, before its clear
  void OnCycle(const PortsIn& in, const PortsOut& out) override {
    SequenceScenario::OnCycle(in, out);
    const Repair& repair = model_.ftq().repair(0);
    if (!snapshot_wanted_ || !repair.valid || !repair.clear) return;
    snapshot_ = model_.hist(0);
    snapshot_wanted_ = false;
    clears_seen_++;
  }

  // Push B's first outcomes onto a cleared history and onto one that kept A's buffer
  bool LeakWouldShow() const {
    History::Thread clean;
    History::Thread leaky = snapshot_;
    leaky.state = HistCkpt{};
    for (uint64_t i = 0; i < kLearnIterations; ++i) {
      const bool taken = i % 4 != 3;
      History::PushBit(clean, taken);
      History::PushBit(leaky, taken);
      if (clean.state.fold != leaky.state.fold) return true;
    }
    return false;
  }

  void Compare() {
    Run& run = runs_.back();
    ++checks_;
    Check(!snapshot_wanted_, "the model cleared no history at the switch from A" + std::to_string(run.tenant_a));
    run.leak = LeakWouldShow();
    leaks_ += run.leak ? 1 : 0;
    const Run& base = runs_.front();
    for (size_t i = 0; i < kObserved; ++i) {
      FetchOut seen = run.blocks[i];
      seen.fsn = base.blocks[i].fsn;
      Check(SamePayload(seen, base.blocks[i]), "B's block " + std::to_string(i) + " after A" +
                                                   std::to_string(run.tenant_a) + " is " + Describe(run.blocks[i]) +
                                                   ", after A0 " + Describe(base.blocks[i]));
    }
  }

  std::string Details() const override {
    std::ostringstream s;
    s << SequenceScenario::Details() << ", mode " << int(mode_) << ", switch by "
      << (by_mispredict_ ? "mispredict" : "start") << ", B trained in " << rounds_ << " rounds, switches "
      << runs_.size() << ", clears " << clears_seen_ << ", leaks that would show " << leaks_
      << ", TAGE-decided first not-taken " << tage_decided_;
    return s.str();
  }

 private:
  uint8_t mode_;
  bool by_mispredict_;
  uint64_t loop_b_ = 0;
  std::array<uint64_t, 3> loops_a_{};
  std::array<uint64_t, 2> first_taken_{};
  std::array<bool, 2> taken_once_{};
  std::function<bool(uint64_t, Branch&)> program_rule_;
  uint64_t b_iterations_ = 0;
  uint64_t a_iterations_ = 0;
  int current_a_ = 0;
  uint64_t mispredicts_ = 0;

  bool round_started_ = false;
  bool round_missed_ = false;
  uint64_t round_end_ = 0;
  int rounds_ = 0;
  int clean_rounds_ = 0;

  std::vector<Run> runs_;
  bool recording_ = false;
  bool snapshot_wanted_ = false;
  History::Thread snapshot_;
  int clears_seen_ = 0;
  int leaks_ = 0;
  bool tage_seen_ = false;
  int tage_decided_ = 0;
};
