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

// The switch of the thread under test from tenant A back to tenant B
enum class Switch {
  kStart,           // start redirect
  kMispredict,      // execute mispredict at a block of A that carries B's context
  kOlderExecute,    // execute mispredict into B at a young block, then one at an older A block
  kOlderPredecode,  // the same with the older redirect on the predecode port
  kOlderMarked,     // B's own blocks: into A at a young block, back to B at an older one, then
                    // a mispredict at a still older B block, marked by both clears
  kSameCycle,       // as kOlderExecute, with the older redirect accepted in the cycle of the clear
  kNextCycle,       // the same one cycle later, the first cycle after the marks are set
  kRewritten,       // B's own blocks written after a clear into the entries that it marked
  kOtherClear,      // B's own blocks in flight across a context change of the other thread
  kReplay,          // replays at a marked block and with A's fields while B's queue is full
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
    case Switch::kSameCycle:
      return "same cycle";
    case Switch::kNextCycle:
      return "next cycle";
    case Switch::kRewritten:
      return "rewritten";
    case Switch::kOtherClear:
      return "other clear";
    case Switch::kReplay:
      return "replay";
  }
  return "?";
}

// The last three kinds must keep B's path history, so B's first prediction at K follows it
bool KeepsHistory(Switch kind) {
  return kind == Switch::kRewritten || kind == Switch::kOtherClear || kind == Switch::kReplay;
}

// Tenant B runs a loop whose indirect call at K calls M1 to M4 in turn, each method returning to
// K + 2, where a jal goes back to K, so ITTAGE learns from the path history which method comes
// next. Tenant A then runs jals that leave the path history B's loop has after method m, and
// the thread switches back to B at K in one of the ways above. B's first prediction at K must be
// the same whatever A ran. Each variant steers towards a different method if the histories
// crossed the switch, which the scenario confirms from the model's ITTAGE. B's loop retires
// nothing after its training, so that the entries of K stay the same over the variants.
//
// In the kinds that keep the history, B runs the jals itself and must reach K with their path
// history, so its first prediction at K is the method after m. Any clear on the way would give
// the prediction of an empty history instead.
class TenantHistoryScenario : public SequenceScenario {
 public:
  TenantHistoryScenario(const std::string& name, uint8_t mode, std::vector<Switch> kinds, uint64_t seed,
                        const BpuModel& model, int tid = 0)
      : SequenceScenario(name, seed, model), mode_(mode), kinds_(std::move(kinds)), tid_(tid) {
    core_.retire_latency = 10;
    core_.redirect_latency = 4 + rng_() % 3;
    PlaceLoop();

    if (mode != kModeSingle) Mode(mode);
    if (std::find(kinds_.begin(), kinds_.end(), Switch::kOtherClear) != kinds_.end()) PlaceOther();
    Then("start B at K", [this]() {
      StartB();
      training_ = true;
      return true;
    });
    Then("B learns its calls", [this]() {
      if (k_seen_ < 300 || k_seen_ - k_last_miss_ < 150) return false;
      b_ctx_ = model_.context(tid_);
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
  static constexpr uint16_t kOtherAsid = 5;

  struct Variant {
    size_t kind = 0;
    int method = -1;  // A's path history is the one after this method, -1 for none
    int tenant = 0;
    uint64_t region = 0;
    uint64_t entry = 0;
    uint64_t straight = 0;  // first window of straight code
    uint64_t a_region = 0;  // replay kind: A's straight code, away from B's jals
    uint64_t steer_phr = 0;
    bool steer_valid = false;
    uint64_t steer_target = 0;
    bool clear_seen = false;
    bool restore_seen = false;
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
    Program& p = core_.thread(tid_).program;
    for (int m = 0; m < kMethods; ++m) p.Add(Method(m), kBrRet, K() + kInstr);
    p.Add(K() + kInstr, kBrJal, K());
    p.rule = [this](uint64_t pc, Branch& b) {
      if (pc != K()) return false;
      b.type = kBrIcall;
      b.target = Method(static_cast<int>(calls_++ % kMethods));
      return true;
    };
  }

  // Two-block loop of the other thread, in the BTB sets of the last region of the first row, so
  // that it evicts nothing of B's
  void PlaceOther() {
    const int other = 1 - tid_;
    other_loop_ = loop_ + 16 + kRegionWindows * (kRegionsPerSets - 1) + kBtbSets * 7;
    AddLoop(core_.thread(other).program, other_loop_);
    Then("start the other thread", [this, other]() {
      core_.Start(other, Pc(other_loop_, 0), kUser, other_asid_);
      return true;
    });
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
    Program& p = core_.thread(tid_).program;
    for (size_t j = 0; j < bits.size(); ++j) {
      const uint8_t target = static_cast<uint8_t>(slot ^ bits[j]);
      p.Add(Pc(v.region + j, slot), kBrJal, Pc(v.region + j + 1, target));
      slot = target;
    }
    v.straight = v.region + bits.size();
    return v;
  }

  // Straight code of B in the replay kind, longer than the thread's share of the FTQ, then a
  // jal to K whose path bits are those of B's jal
  uint64_t ReplayStraight() const { return mode_ == kModeSingle ? 80 : 40; }

  void PlaceReplay(Variant& v) {
    v.a_region = PlaceChain({}).region;
    const uint8_t slot = static_cast<uint8_t>(((kslot_ ^ kJalBits) & 3) + 4 * (1 + rng_() % 3));
    core_.thread(tid_).program.Add(Pc(v.straight + ReplayStraight(), slot), kBrJal, K());
  }

  void StartB() {
    core_.Start(tid_, K(), kTenantB.priv, kTenantB.asid);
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
    if (kind == Switch::kReplay) PlaceReplay(v);
    const size_t index = variants_.size();
    variants_.push_back(v);
    const bool own = kind == Switch::kOlderMarked || kind == Switch::kRewritten || kind == Switch::kOtherClear;
    const Tenant a = own ? kTenantB : kTenantsA[tenant];
    const std::string label = std::string(SwitchName(kind)) + " variant " + std::to_string(index);

    // The replay kind starts A on straight code of its own and sends it to B's jals later
    Then("start the jals for " + label, [this, index, a, kind]() {
      const Variant& v = variants_[index];
      current_ = index;
      straight_seen_ = 0;
      if (kind == Switch::kReplay) {
        Watch(v.a_region, v.a_region + kRegionWindows);
      } else {
        Watch(v.straight, v.region + kRegionWindows);
      }
      core_.thread(tid_).hold_retire = false;
      core_.Start(tid_, kind == Switch::kReplay ? Pc(v.a_region, 0) : v.entry, a.priv, a.asid);
      return true;
    });
    Then("the jals run", [this]() { return straight_seen_ >= 4; }, 4000);

    switch (kind) {
      case Switch::kStart:
        Do("start B", [this, index]() {
          Steer(index, model_.hist(tid_).state.phr);
          StartB();
          Arm();
        });
        break;
      case Switch::kMispredict:
        Do("mispredict into B", [this, index]() {
          const FetchOut f = Held(0);
          Steer(index, (model_.ftq_entry(tid_, f.fsn).ckpt.hist.phr << 2) | kJalBits);
          Inject(true, f.fsn, RedirectSlot(), K(), kTenantB);
          calls_ = 0;
          Arm();
        });
        break;
      case Switch::kOlderExecute:
      case Switch::kOlderPredecode:
        Do("hold retire", [this]() { core_.thread(tid_).hold_retire = true; });
        Then("three A blocks held", [this]() { return HeldCount() >= 3; });
        Do("younger mispredict into B", [this, index]() {
          older_ = Held(2);
          Steer(index, (model_.ftq_entry(tid_, older_.fsn).ckpt.hist.phr << 2) | kJalBits);
          const uint64_t elsewhere = Pc(variants_[index].region + kRegionWindows - 8, 0);
          Inject(true, Held(0).fsn, static_cast<uint8_t>(2 * (rng_() % 8)), elsewhere, kTenantB);
        });
        Wait(6 + rng_() % 6);
        Do("older mispredict into K", [this, kind]() {
          const Context now = model_.context(tid_);
          Check(now == b_ctx_, "thread " + std::to_string(tid_) + " is not in B's context before the older redirect");
          Check(model_.ftq_entry(tid_, older_.fsn).meta.ctx != now,
                "the older block FSN " + std::to_string(older_.fsn) + " is not of A's context");
          Inject(kind == Switch::kOlderExecute, older_.fsn, RedirectSlot(), K(), kTenantB);
          calls_ = 0;
          Arm();
        });
        break;
      case Switch::kOlderMarked:
        Do("hold retire", [this]() { core_.thread(tid_).hold_retire = true; });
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
          const Context now = model_.context(tid_);
          const Ftq::Entry& entry = model_.ftq_entry(tid_, older_.fsn);
          Check(now == b_ctx_ && entry.meta.ctx == now && entry.clear_mark,
                "the oldest block FSN " + std::to_string(older_.fsn) + " is not a marked block of B's context");
          Steer(index, (entry.ckpt.hist.phr << 2) | kJalBits);
          Inject(index % 2 == 0, older_.fsn, RedirectSlot(), K(), kTenantB);
          calls_ = 0;
          Arm();
        });
        break;
      case Switch::kSameCycle:
      case Switch::kNextCycle:
        RunSoon(index, kind == Switch::kSameCycle ? 1 : 2);
        break;
      case Switch::kRewritten:
        RunRewritten(index, tenant);
        break;
      case Switch::kOtherClear:
        RunOtherClear(index);
        break;
      case Switch::kReplay:
        RunReplay(index, tenant);
        break;
    }
    Then("B's first block at K after the " + label, [this]() { return !armed_; }, 8000);
    Do("compare with the baseline", [this, index]() { Compare(index); });
  }

  // A redirect presented in cycle p acts in p+1 and presents its clear in p+2, so an older
  // mispredict presented one cycle later meets the clear and one presented two cycles later
  // finds the marks
  void RunSoon(size_t index, uint64_t delay) {
    Do("hold retire", [this]() { core_.thread(tid_).hold_retire = true; });
    Then("A blocks held", [this]() { return HeldCount() >= (mode_ == kModeSingle ? 36 : 3); });
    Do("younger mispredict into B", [this, index]() {
      older_ = OlderBlock(index);
      Steer(index, (model_.ftq_entry(tid_, older_.fsn).ckpt.hist.phr << 2) | kJalBits);
      const uint64_t elsewhere = Pc(variants_[index].region + kRegionWindows - 8, 0);
      Inject(true, Held(0).fsn, static_cast<uint8_t>(2 * (rng_() % 8)), elsewhere, kTenantB);
      younger_cycle_ = now_;
    });
    Then("older mispredict into K " + std::to_string(delay) + " cycles later", [this, index, delay]() {
      if (now_ < younger_cycle_ + delay) return false;
      Check(model_.ftq_entry(tid_, older_.fsn).meta.ctx != b_ctx_,
            "the older block FSN " + std::to_string(older_.fsn) + " is not of A's context");
      Inject(index % 2 == 0, older_.fsn, RedirectSlot(), K(), kTenantB);
      calls_ = 0;
      Arm();
      return true;
    });
  }

  // B's blocks are marked by a switch to A, then squashed by a start of B, whose new blocks take
  // the same entries and must not inherit the marks
  void RunRewritten(size_t index, int tenant) {
    Do("hold retire", [this]() { core_.thread(tid_).hold_retire = true; });
    Then("twelve B blocks held", [this]() { return HeldCount() >= 12; });
    Do("mispredict into A", [this, index, tenant]() {
      const uint64_t elsewhere = Pc(variants_[index].region + kRegionWindows - 8, 0);
      Inject(true, Held(0).fsn, static_cast<uint8_t>(2 * (rng_() % 8)), elsewhere, kTenantsA[tenant]);
    });
    Wait(4);
    Do("note the marked entries", [this]() {
      marked_.fill(false);
      int count = 0;
      for (uint16_t fsn = model_.head(tid_); fsn != model_.tail(tid_); ++fsn) {
        if (!model_.ftq_entry(tid_, fsn).clear_mark) continue;
        marked_[Ftq::Index(tid_, fsn, mode_)] = true;
        ++count;
      }
      Check(count >= 12, "the switch to A marked only " + std::to_string(count) + " blocks");
    });
    Then("start B's jals again", [this, index]() {
      straight_seen_ = 0;
      core_.Start(tid_, variants_[index].entry, kTenantB.priv, kTenantB.asid);
      return true;
    });
    Then("the jals run again", [this]() { return straight_seen_ >= 4; }, 4000);
    Then("three B blocks held", [this]() { return HeldCount() >= 3; });
    Do("mispredict at a rewritten block into K", [this, index]() {
      older_ = RewrittenBlock();
      const Ftq::Entry& entry = model_.ftq_entry(tid_, older_.fsn);
      Check(model_.context(tid_) == b_ctx_ && entry.meta.ctx == b_ctx_ && !entry.clear_mark,
            "the block FSN " + std::to_string(older_.fsn) + " is not an unmarked block of B's context");
      Steer(index, (entry.ckpt.hist.phr << 2) | kJalBits);
      Inject(index % 2 == 0, older_.fsn, RedirectSlot(), K(), kTenantB);
      calls_ = 0;
      Arm();
    });
  }

  // The other thread changes context while B's blocks are held, and B mispredicts at one of
  // them from the cycle of the other thread's clear on
  void RunOtherClear(size_t index) {
    const uint64_t delay = std::array<uint64_t, 5>{{2, 1, 2, 3, 8}}[variants_[index].method + 1];
    Do("hold retire", [this]() { core_.thread(tid_).hold_retire = true; });
    Then("three B blocks held", [this]() { return HeldCount() >= 3; });
    Then("context change of the other thread", [this, index]() {
      const int other = 1 - tid_;
      const Core::Thread& thread = core_.thread(other);
      if (thread.blocks.empty()) return false;

      // Keep the other thread on its path: the redirect repeats the jal that ends its block
      const FetchOut f = thread.blocks.rbegin()->second;
      other_asid_ = other_asid_ == kOtherAsid ? kOtherAsid + 1 : kOtherAsid;
      InjectFor(other, true, f.fsn, f.end_slot, f.next_pc, Tenant{kUser, other_asid_});
      older_ = Held(2);
      Steer(index, (model_.ftq_entry(tid_, older_.fsn).ckpt.hist.phr << 2) | kJalBits);
      younger_cycle_ = now_;
      ++other_clears_;
      return true;
    });
    Then("mispredict into K " + std::to_string(delay) + " cycles later", [this, index, delay]() {
      if (now_ < younger_cycle_ + delay) return false;
      const Ftq::Entry& entry = model_.ftq_entry(tid_, older_.fsn);
      Check(model_.context(tid_) == b_ctx_ && entry.meta.ctx == b_ctx_ && !entry.clear_mark,
            "the block FSN " + std::to_string(older_.fsn) + " is not an unmarked block of B's context");
      Inject(index % 2 == 0, older_.fsn, RedirectSlot(), K(), kTenantB);
      calls_ = 0;
      Arm();
      return true;
    });
  }

  // A switches into B's jals with A's blocks held, which the clear marks. B's straight code then
  // fills the thread's share before the jal to K, and two replays come while it waits: one at a
  // marked A block with B's fields and one at a B block with A's fields. Neither may clear B's
  // history or change its context, so K is reached with the path history of B's jals.
  void RunReplay(size_t index, int tenant) {
    Do("hold retire", [this]() { core_.thread(tid_).hold_retire = true; });
    Then("three A blocks held", [this]() { return HeldCount() >= 3; });
    Do("mispredict into B's jals", [this, index]() {
      const Variant& v = variants_[index];
      older_ = Held(1);

      // Put the jal into A's code, because the replay sends the block again and the core runs it
      const FetchOut f = Held(0);
      const uint8_t slot = static_cast<uint8_t>(2 * (rng_() % 8));
      core_.thread(tid_).program.Add(Pc(PcWindow(f.pc), slot), kBrJal, v.entry);
      Inject(true, f.fsn, slot, v.entry, kTenantB);
      Watch(v.straight, v.straight + ReplayStraight());
      straight_seen_ = 0;
    });
    Then("B's share is full", [this]() {
      return straight_seen_ >= 8 && now_ >= core_.thread(tid_).last_transfer_cycle + 40;
    }, 4000);
    Do("replay at a marked block of A", [this, index]() {
      const Ftq::Entry& entry = model_.ftq_entry(tid_, older_.fsn);
      Check(model_.context(tid_) == b_ctx_ && entry.meta.ctx != b_ctx_ && entry.clear_mark,
            "the replayed block FSN " + std::to_string(older_.fsn) + " is not a marked block of A");
      Steer(index, (model_.hist(tid_).state.phr << 2) | kJalBits);
      replay_clears_ = 0;
      core_.Replay(tid_, older_.fsn, static_cast<uint8_t>(2 * (rng_() % 8)));
      replay_cycle_ = now_;
    });
    Then("the blocks are sent again", [this]() {
      return now_ >= replay_cycle_ + 10 && now_ >= core_.thread(tid_).last_transfer_cycle + 20;
    });
    Do("replay at a block of B with A's fields", [this, tenant]() {
      const FetchOut b = Held(2);
      const Ftq::Entry& entry = model_.ftq_entry(tid_, b.fsn);
      Check(entry.meta.ctx == b_ctx_ && !entry.clear_mark,
            "the replayed block FSN " + std::to_string(b.fsn) + " is not an unmarked block of B");
      const Tenant& a = kTenantsA[tenant];
      core_.Replay(tid_, b.fsn, static_cast<uint8_t>(2 * (rng_() % 8)), a.priv, a.asid);
      replay_cycle_ = now_;
    });
    Then("B's blocks are sent again", [this]() {
      return now_ >= replay_cycle_ + 10 && now_ >= core_.thread(tid_).last_transfer_cycle + 20;
    });
    Do("release retire", [this]() {
      Check(model_.context(tid_) == b_ctx_, "a replay changed the context of thread " + std::to_string(tid_));
      core_.thread(tid_).hold_retire = false;
      calls_ = 0;
      Arm();
    });
  }

  // A block of the watched straight code held by the core, youngest first
  FetchOut Held(int from_youngest) const {
    const Core::Thread& t = core_.thread(tid_);
    int n = 0;
    for (auto it = t.blocks.rbegin(); it != t.blocks.rend(); ++it) {
      if (!Watched(it->second)) continue;
      if (n++ == from_youngest) return it->second;
    }
    Fail("core holds no watched block " + std::to_string(from_youngest) + " from the youngest");
  }

  int HeldCount() const {
    int n = 0;
    for (const auto& entry : core_.thread(tid_).blocks) n += Watched(entry.second) ? 1 : 0;
    return n;
  }

  // Straight blocks of the code that the current step watches
  void Watch(uint64_t first, uint64_t end) {
    watch_first_ = first;
    watch_end_ = end;
  }

  bool Watched(const FetchOut& f) const {
    return PcSlot(f.pc) == 0 && PcWindow(f.pc) >= watch_first_ && PcWindow(f.pc) < watch_end_;
  }

  // The older block of the soon kinds, in single-thread mode alternately from both FTQ halves
  FetchOut OlderBlock(size_t index) const {
    if (mode_ != kModeSingle) return Held(2);
    const bool upper = index % 4 >= 2;
    const int count = HeldCount();
    for (int k = 2; k < count; ++k) {
      const FetchOut f = Held(k);
      if ((Ftq::Index(tid_, f.fsn, mode_) >= kFtqShareSmt) == upper) return f;
    }
    Fail(std::string("no held block of A in the ") + (upper ? "upper" : "lower") + " half of the FTQ");
  }

  FetchOut RewrittenBlock() const {
    const int count = HeldCount();
    for (int k = 1; k < count; ++k) {
      const FetchOut f = Held(k);
      if (marked_[Ftq::Index(tid_, f.fsn, mode_)]) return f;
    }
    Fail("no held block of B sits in an entry that the switch to A marked");
  }

  // Taken jal redirect at (fsn, slot) of the thread under test, or of another thread
  void Inject(bool execute, uint16_t fsn, uint8_t slot, uint64_t target, const Tenant& tenant) {
    InjectFor(tid_, execute, fsn, slot, target, tenant);
  }

  void InjectFor(int tid, bool execute, uint16_t fsn, uint8_t slot, uint64_t target, const Tenant& tenant) {
    Core::Injection injection;
    injection.valid = true;
    RedirectIn r;
    r.valid = true;
    r.kind = kRedirMispredict;
    r.tid = static_cast<uint8_t>(tid);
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
    const Ittage::Response response = Ittage::Respond(model_.ittage().Lookup(K(), tid_, mode_, phr), b_ctx_);
    v.steer_valid = response.meta.provider_valid;
    v.steer_target = response.target;
    v.clear_seen = false;
    watching_clear_ = true;
  }

  void Arm() {
    armed_ = true;
    armed_transfers_ = 0;
    arm_cycle_ = now_;
  }

  void OnTransfer(const FetchOut& f) override {
    SequenceScenario::OnTransfer(f);
    if (f.tid != tid_) return;
    if (training_ && f.pc == K()) {
      ++k_seen_;
      if (core_.thread(tid_).mispredicts != mispredicts_) k_last_miss_ = k_seen_;
      mispredicts_ = core_.thread(tid_).mispredicts;
    }
    if (PcWindow(f.pc) >= watch_first_ && PcWindow(f.pc) < watch_end_) ++straight_seen_;
    if (!armed_) return;
    if (++armed_transfers_ > 400) Fail("no block at K in 400 transfers after the switch");
    if (f.pc != K()) return;
    armed_ = false;
    variants_[current_].first = f;
  }

  // The switch's clear: the model presents the repair in the cycle after it takes the redirect.
  // A redirect presented in the arming cycle shows its repair here one cycle later.
  void OnCycle(const PortsIn& in, const PortsOut& out) override {
    SequenceScenario::OnCycle(in, out);
    if (!watching_clear_ || variants_.empty()) return;
    const Repair& repair = model_.ftq().repair(tid_);
    const Switch kind = kinds_[variants_[current_].kind];
    const bool mispredict = repair.restore && repair.apply;
    if (kind == Switch::kReplay) {
      replay_clears_ += repair.valid && repair.clear ? 1 : 0;
      return;
    }
    if (KeepsHistory(kind)) {
      if (!repair.valid || !mispredict || !armed_ || now_ <= arm_cycle_) return;
      variants_[current_].clear_seen = repair.clear;
      variants_[current_].restore_seen = !repair.clear;
      watching_clear_ = false;
      return;
    }
    if (!repair.valid || !repair.clear) return;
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
      case Switch::kSameCycle:
      case Switch::kNextCycle:
        expected = mispredict && armed_ && now_ > arm_cycle_;
        break;
      default:
        break;
    }
    if (expected) {
      variants_[current_].clear_seen = true;
      watching_clear_ = false;
    }
  }

  void Compare(size_t index) {
    Variant& v = variants_[index];
    const Switch kind = kinds_[v.kind];
    const std::string name = std::string(SwitchName(kind)) + " of variant " + std::to_string(index);
    ++checks_;
    if (kind == Switch::kReplay) {
      watching_clear_ = false;
      Check(replay_clears_ == 0, "the model cleared the history " + std::to_string(replay_clears_) +
                                     " times between the replays and K in the " + name);
    } else if (KeepsHistory(kind)) {
      Check(v.restore_seen && !v.clear_seen, "the model did not restore the history at the " + name);
    } else {
      Check(v.clear_seen, "the model cleared no history at the " + name);
    }
    Check(v.first.pc == K(), "variant " + std::to_string(index) + " has no block at K");
    if (v.method < 0) {
      baseline_[v.kind] = v.first;
      return;
    }
    if (KeepsHistory(kind)) {
      Check(v.first.next_pc == v.steer_target, "B's first block at K after the " + name + " is " +
                                                   Describe(v.first) + ", its path history after method " +
                                                   std::to_string(v.method + 1) + " leads to " + Hex(v.steer_target));
      return;
    }
    const FetchOut& base = baseline_[v.kind];
    FetchOut seen = v.first;
    seen.fsn = base.fsn;
    Check(SamePayload(seen, base), std::string("B's first block at K after the ") + SwitchName(kind) +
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
    if (tid_ != 0) s << ", thread " << tid_;
    for (size_t k = 0; k < kinds_.size(); ++k) {
      int clears = 0;
      int restores = 0;
      int runs = 0;
      for (const Variant& v : variants_) {
        if (v.kind != k || !(v.first.pc == K())) continue;
        ++runs;
        clears += v.clear_seen ? 1 : 0;
        restores += v.restore_seen ? 1 : 0;
      }
      s << ", " << SwitchName(kinds_[k]) << " runs " << runs << " clears " << clears;
      if (KeepsHistory(kinds_[k]) && kinds_[k] != Switch::kReplay) s << " restores " << restores;
      s << " first target " << Hex(baseline_[k].next_pc);
    }
    if (other_clears_ > 0) s << ", other thread clears " << other_clears_;
    s << ", steering variants confirmed " << (confirmed_ ? steered_ : 0);
    return s.str();
  }

 private:
  uint8_t mode_;
  std::vector<Switch> kinds_;
  int tid_;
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
  uint64_t watch_first_ = 0;
  uint64_t watch_end_ = 0;
  uint64_t straight_seen_ = 0;
  FetchOut older_;
  FetchOut middle_;
  bool armed_ = false;
  uint64_t armed_transfers_ = 0;
  uint64_t arm_cycle_ = 0;
  uint64_t younger_cycle_ = 0;
  bool watching_clear_ = false;
  int steered_ = 0;
  bool confirmed_ = false;

  std::array<bool, kFtqDepth> marked_{};
  uint64_t other_loop_ = 0;
  uint16_t other_asid_ = kOtherAsid;
  int other_clears_ = 0;
  uint64_t replay_cycle_ = 0;
  int replay_clears_ = 0;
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

// The ninth ASID of thread 0 reuses the context ID that the thread runs in, so the execute
// mispredict that brings it keeps the thread's privilege and context ID and is a context change
// only because its ASID misses the map. The old tenant's loop pushes ones over the whole buffer
// before the switch. Tenant C's loop head holds a conditional that is taken three times in four,
// counted from each switch, and the reuse walk has removed every entry of the context ID, so C
// trains TAGE from the history that it builds after the switch. C is then started four times,
// each start clearing, and the first round must take its first not-taken prediction from an
// entry trained after the switch. A restore at the switch would have trained C's first entries
// under other indices.
class MapMissScenario : public SequenceScenario {
 public:
  MapMissScenario(const std::string& name, uint64_t seed, const BpuModel& model)
      : SequenceScenario(name, seed, model) {
    core_.retire_latency = 10;
    const uint64_t base = 0x94000 + (rng_() % 0x40) * 0x400 + rng_() % 0x100;
    old_loop_ = base;
    new_loop_ = base + 0x40;
    Program& p = core_.thread(0).program;
    p.Add(Pc(old_loop_, 2), kBrCond, Pc(old_loop_, 8), true);
    p.Add(Pc(old_loop_, 10), kBrJal, Pc(old_loop_, 0));
    p.Add(Pc(new_loop_, 10), kBrJal, Pc(new_loop_, 0));
    p.rule = [this](uint64_t pc, Branch& b) {
      if (pc != Pc(new_loop_, 2)) return false;
      b.type = kBrCond;
      b.target = Pc(new_loop_, 8);
      b.taken = c_iterations_++ % 4 != 3;
      return true;
    };

    // ASIDs 1 to 8 take context IDs 0 to 7, and the first one runs the old loop again
    for (int k = 0; k < 8; ++k) {
      Start(0, Pc(old_loop_, 0), Asid(k));
      Wait(k == 0 ? 2300 : 150);
      Do("ASID " + std::to_string(k + 1) + " maps to its own context ID", [this, k]() {
        Check(model_.context(0).cid == k, "model context ID " + std::to_string(model_.context(0).cid) +
                                              " for the ASID number " + std::to_string(k + 1));
      });
    }
    Then("the first ASID again", [this]() {
      core_.Start(0, Pc(old_loop_, 0), kUser, Asid(0));
      old_iterations_ = 0;
      return true;
    });
    Then("the old loop pushes 300 ones", [this]() { return old_iterations_ >= 300; }, 20000);

    // Switch at the newest held block of the old loop, at its own last slot and type
    Do("hold retire", [this]() { core_.thread(0).hold_retire = true; });
    Then("three old blocks held", [this]() { return core_.thread(0).blocks.size() >= 3; });
    Do("mispredict with the ninth ASID", [this]() {
      const FetchOut f = core_.thread(0).blocks.rbegin()->second;
      before_ = model_.context(0);
      Check(before_.cid == 0, "thread 0 runs in context ID " + std::to_string(before_.cid) + " before the switch");
      Check(model_.ftq_entry(0, f.fsn).ckpt.hist != HistCkpt{}, "the old loop left no history to restore");
      Core::Injection injection;
      injection.valid = true;
      injection.ex.valid = true;
      injection.ex.kind = kRedirMispredict;
      injection.ex.tid = 0;
      injection.ex.fsn = f.fsn;
      injection.ex.slot = f.end_slot;
      injection.ex.type = f.end_type;
      injection.ex.taken = true;
      injection.ex.pc = Pc(new_loop_, 0);
      injection.ex.priv = kUser;
      injection.ex.asid = Asid(8);
      core_.Inject(injection);
      c_iterations_ = 0;
      watching_ = true;
    });
    Then("the switch clears", [this]() { return switch_seen_; }, 20);
    Do("release retire", [this]() {
      Check(switch_clear_, "the model did not clear the history at the ninth ASID");
      Check(model_.context(0) == before_, "the ninth ASID changed the context from " + Hex(before_.Packed()) +
                                              " to " + Hex(model_.context(0).Packed()));
      core_.thread(0).hold_retire = false;
    });
    Then("C runs 40 iterations after the reuse walk", [this]() { return c_iterations_ >= 40; }, 20000);

    // Start C again until TAGE gives its first not-taken prediction
    Then("C learns its first branches", [this]() { return Round(); }, 60000);
    Do("confirm the rounds", [this]() {
      ++checks_;
      Check(tage_round_ == 1, "TAGE gave C's first not-taken prediction from round " + std::to_string(tage_round_) +
                                  ", not from the first round after the switch");
    });
  }

 protected:
  static constexpr int kRounds = 4;

  static uint16_t Asid(int k) { return static_cast<uint16_t>(0x240 + 11 * k); }

  // One round from a start, 12 iterations long
  bool Round() {
    if (!round_started_) {
      core_.Start(0, Pc(new_loop_, 0), kUser, Asid(8));
      c_iterations_ = 0;
      round_started_ = true;
      first_not_taken_seen_ = false;
      ++rounds_;
      return false;
    }
    if (c_iterations_ < 12) return false;
    round_started_ = false;
    return rounds_ >= kRounds;
  }

  void OnTransfer(const FetchOut& f) override {
    SequenceScenario::OnTransfer(f);
    if (f.tid != 0) return;
    if (f.pc == Pc(old_loop_, 0)) ++old_iterations_;

    // The first not-taken prediction of C's loop head in a round, from the model's TAGE
    if (!round_started_ || first_not_taken_seen_ || f.pc != Pc(new_loop_, 0) || f.end_slot != 10) return;
    first_not_taken_seen_ = true;
    const TageSlotMeta& meta = model_.ftq_entry(0, f.fsn).meta.tage.slot[0];
    if (tage_round_ == 0 && meta.provider_valid && (meta.provider_ctr >> 2) == 0) tage_round_ = rounds_;
  }

  // The switch's repair, presented in the cycle after the mispredict is taken
  void OnCycle(const PortsIn& in, const PortsOut& out) override {
    SequenceScenario::OnCycle(in, out);
    const Repair& repair = model_.ftq().repair(0);
    if (!watching_ || !repair.valid) return;
    switch_seen_ = true;
    switch_clear_ = repair.clear;
    watching_ = false;
  }

  std::string Details() const override {
    std::ostringstream s;
    s << SequenceScenario::Details() << ", switch clear " << switch_clear_ << ", rounds " << rounds_
      << ", first TAGE not-taken in round " << tage_round_;
    return s.str();
  }

 private:
  uint64_t old_loop_ = 0;
  uint64_t new_loop_ = 0;
  uint64_t old_iterations_ = 0;
  uint64_t c_iterations_ = 0;
  Context before_;
  bool watching_ = false;
  bool switch_seen_ = false;
  bool switch_clear_ = false;
  bool round_started_ = false;
  bool first_not_taken_seen_ = false;
  int rounds_ = 0;
  int tage_round_ = 0;
};
