// Commit log replay check of every test program
#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "chj_trace.h"

using chj::trace::ControlClass;
using chj::trace::Decoded;
using chj::trace::ProgramTrace;
using chj::trace::Retired;

namespace {

const std::vector<std::string> PROGRAMS = {
    "loop_kernel",        "nested_loops",         "jump_table",        "recursion",
    "call_return",        "vcall_array_sorted",   "vcall_array_random", "vcall_array_interleaved",
    "vcall_list_sorted",  "vcall_list_random",    "vcall_list_interleaved", "straddle",
    "hostile_alias",
};

constexpr size_t MIN_INSTRUCTIONS = 2000;
constexpr size_t MAX_INSTRUCTIONS = 200000;
constexpr unsigned MACHINE_MODE = 3;

unsigned passed = 0;
unsigned failed = 0;
size_t total_checked_loads = 0;

void check(bool condition, const std::string& program, const std::string& what)
{
  if (condition) {
    passed++;
    std::printf("PASS %s: %s\n", program.c_str(), what.c_str());
  } else {
    failed++;
    std::printf("FAIL %s: %s\n", program.c_str(), what.c_str());
  }
}

std::string hex(uint64_t value)
{
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

uint64_t extend_load(uint64_t raw, const Decoded& decoded)
{
  unsigned bits = decoded.memory_bytes * 8;
  if (decoded.is_float) {
    return bits == 32 ? (raw | 0xffffffff00000000ull) : raw;
  }
  if (decoded.is_unsigned || bits == 64) {
    return raw;
  }
  uint64_t sign = 1ull << (bits - 1);
  return (raw ^ sign) - sign;
}

uint64_t truncate(uint64_t value, unsigned bytes)
{
  return bytes == 8 ? value : value & ((1ull << (bytes * 8)) - 1);
}

bool is_call(ControlClass control)
{
  return control == ControlClass::call || control == ControlClass::indirect_call;
}

// Replay the whole log against an architectural register file and a memory mirror.
// Every address, loaded value, stored value and next PC must follow from the decoder
// and the earlier records. Returns the first mismatch, or an empty string.
std::string replay(const std::vector<Retired>& records, const chj::trace::ElfImage& image, size_t& checked_loads)
{
  uint64_t x[32] = {};
  uint64_t f[32] = {};
  bool f_known[32] = {};
  chj::trace::Memory mirror = image.memory;
  checked_loads = 0;

  for (size_t index = 0; index < records.size(); index++) {
    const Retired& record = records[index];
    const Decoded& decoded = record.decoded;
    std::string where = "record " + std::to_string(index) + " at " + hex(record.pc) + ": ";

    // Memory access
    if (decoded.is_load || decoded.is_store) {
      uint64_t address = x[decoded.rs1] + static_cast<uint64_t>(static_cast<int64_t>(decoded.immediate));
      if (!record.memory.valid || record.memory.address != address || record.memory.is_store != decoded.is_store ||
          record.memory.size != decoded.memory_bytes) {
        return where + "access does not match base + offset " + hex(address);
      }
      bool in_image = mirror.mapped(address) && mirror.mapped(address + decoded.memory_bytes - 1);
      if (decoded.is_load && in_image && record.rd.valid) {
        uint64_t expected = extend_load(mirror.read(address, decoded.memory_bytes), decoded);
        if (record.rd.value != expected || record.memory.value != expected) {
          return where + "loaded " + hex(record.rd.value) + ", memory image holds " + hex(expected);
        }
        checked_loads++;
      }
      if (decoded.is_store) {
        bool known = !decoded.is_float || f_known[decoded.rs2];
        uint64_t data = decoded.is_float ? f[decoded.rs2] : x[decoded.rs2];
        if (known && record.memory.value != truncate(data, decoded.memory_bytes)) {
          return where + "stored " + hex(record.memory.value) + ", register holds " + hex(data);
        }
        mirror.write(address, decoded.memory_bytes, record.memory.value);
      }
    } else if (record.memory.valid) {
      return where + "memory access by an instruction that is not a load or store";
    }

    // Next PC and link value
    uint64_t fall_through = record.pc + record.length;
    uint64_t target = fall_through;
    bool either = false;
    switch (decoded.control) {
      case ControlClass::branch:
        target = decoded.target;
        either = true;
        break;
      case ControlClass::jal:
      case ControlClass::call:
        target = decoded.target;
        break;
      case ControlClass::jalr:
      case ControlClass::ret:
      case ControlClass::indirect_call:
        target = (x[decoded.rs1] + static_cast<uint64_t>(static_cast<int64_t>(decoded.immediate))) & ~1ull;
        break;
      case ControlClass::none:
        break;
    }
    if (decoded.control != ControlClass::none && decoded.control != ControlClass::branch && decoded.rd != 0 &&
        (!record.rd.valid || record.rd.value != fall_through)) {
      return where + "link value is not pc + length";
    }
    if (index + 1 < records.size()) {
      uint64_t next = records[index + 1].pc;
      if (next != target && !(either && next == fall_through)) {
        return where + "next pc " + hex(next) + ", expected " + hex(target);
      }
    }

    // Register write
    if (record.rd.valid) {
      if (record.rd.is_float) {
        f[record.rd.index] = record.rd.value;
        f_known[record.rd.index] = true;
      } else if (record.rd.index != 0) {
        x[record.rd.index] = record.rd.value;
      }
    }
  }
  return "";
}

// Checks that each program does what its name says

void check_loop_kernel(const std::string& name, const std::vector<Retired>& retired)
{
  std::map<uint64_t, unsigned> taken;
  for (size_t i = 0; i + 1 < retired.size(); i++) {
    const Decoded& decoded = retired[i].decoded;
    if (decoded.control == ControlClass::branch && retired[i + 1].pc == decoded.target &&
        decoded.target < retired[i].pc && (decoded.target >> 5) == (retired[i].pc >> 5)) {
      taken[retired[i].pc]++;
    }
  }
  unsigned best = 0;
  for (const auto& entry : taken) {
    best = std::max(best, entry.second);
  }
  check(best >= 3900, name, "one-window loop branch taken " + std::to_string(best) + " times");
}

void check_nested_loops(const std::string& name, const std::vector<Retired>& retired)
{
  std::map<uint64_t, unsigned> taken;
  for (size_t i = 0; i + 1 < retired.size(); i++) {
    const Decoded& decoded = retired[i].decoded;
    if (decoded.control == ControlClass::branch && decoded.target < retired[i].pc &&
        retired[i + 1].pc == decoded.target) {
      taken[retired[i].pc]++;
    }
  }
  unsigned loops = 0;
  for (const auto& entry : taken) {
    loops += entry.second >= 10 ? 1 : 0;
  }
  check(loops >= 3, name, std::to_string(loops) + " backward branches taken at least 10 times");
}

bool in_section(const chj::trace::ElfImage& image, const std::string& section_name, uint64_t address)
{
  for (const chj::trace::ElfSection& section : image.sections) {
    if (section.name == section_name && address >= section.address && address - section.address < section.size) {
      return true;
    }
  }
  return false;
}

void check_jump_table(const std::string& name, const std::vector<Retired>& retired,
                      const chj::trace::ElfImage& image)
{
  // Find the indirect jump with the most targets
  std::map<uint64_t, std::set<uint64_t>> targets;
  for (size_t i = 0; i + 1 < retired.size(); i++) {
    if (retired[i].decoded.control == ControlClass::jalr) {
      targets[retired[i].pc].insert(retired[i + 1].pc);
    }
  }
  uint64_t jump_pc = 0;
  size_t best = 0;
  for (const auto& entry : targets) {
    if (entry.second.size() > best) {
      best = entry.second.size();
      jump_pc = entry.first;
    }
  }
  check(best >= 8, name, "table jump reaches " + std::to_string(best) + " distinct targets");

  // Each of its executions follows a load from the table in .rodata
  unsigned jumps = 0;
  unsigned table_reads = 0;
  for (size_t i = 0; i < retired.size(); i++) {
    if (retired[i].pc != jump_pc) {
      continue;
    }
    jumps++;
    for (size_t j = i; j > 0 && j + 6 > i; j--) {
      const Retired& earlier = retired[j - 1];
      if (earlier.decoded.is_load && in_section(image, ".rodata", earlier.memory.address)) {
        table_reads++;
        break;
      }
    }
  }
  check(jumps > 0 && table_reads == jumps, name,
        std::to_string(table_reads) + " of " + std::to_string(jumps) + " table jumps follow a .rodata load");
}

void check_recursion(const std::string& name, const std::vector<Retired>& retired)
{
  long depth = 0;
  long deepest = 0;
  unsigned deep_entries = 0;
  for (const Retired& record : retired) {
    if (is_call(record.decoded.control)) {
      depth++;
      deep_entries += depth == 34 ? 1 : 0;
    } else if (record.decoded.control == ControlClass::ret) {
      depth--;
    }
    deepest = std::max(deepest, depth);
  }
  check(deepest >= 101, name, "call depth reaches " + std::to_string(deepest));
  check(deep_entries >= 4, name, "passes 33 levels " + std::to_string(deep_entries) + " times");
  check(depth == 0, name, "calls and returns balance");
}

void check_call_return(const std::string& name, const std::vector<Retired>& retired)
{
  unsigned calls = 0;
  unsigned returns = 0;
  unsigned return_after_return = 0;
  unsigned call_after_return = 0;
  for (size_t i = 0; i < retired.size(); i++) {
    ControlClass control = retired[i].decoded.control;
    calls += is_call(control) ? 1 : 0;
    if (control != ControlClass::ret) {
      continue;
    }
    returns++;
    for (size_t j = i + 1; j < retired.size(); j++) {
      ControlClass next = retired[j].decoded.control;
      if (next == ControlClass::none) {
        continue;
      }
      return_after_return += next == ControlClass::ret ? 1 : 0;
      call_after_return += is_call(next) ? 1 : 0;
      break;
    }
  }
  check(calls >= 2000 && calls == returns, name,
        std::to_string(calls) + " calls and " + std::to_string(returns) + " returns");
  check(return_after_return >= 500, name,
        std::to_string(return_after_return) + " returns whose next jump is a return");
  check(call_after_return >= 500, name, std::to_string(call_after_return) + " returns whose next jump is a call");
}

void check_vcall(const std::string& name, const std::vector<Retired>& retired)
{
  // Indirect call sites, their targets and how often the target changes
  std::map<uint64_t, std::vector<uint64_t>> sites;
  std::set<uint64_t> all_targets;
  for (size_t i = 0; i + 1 < retired.size(); i++) {
    if (retired[i].decoded.control == ControlClass::indirect_call) {
      sites[retired[i].pc].push_back(retired[i + 1].pc);
      all_targets.insert(retired[i + 1].pc);
    }
  }
  size_t calls = 0;
  size_t changes = 0;
  for (const auto& site : sites) {
    calls += site.second.size();
    for (size_t i = 1; i < site.second.size(); i++) {
      changes += site.second[i] != site.second[i - 1] ? 1 : 0;
    }
  }
  check(calls >= 3800, name, std::to_string(calls) + " indirect calls");
  check(all_targets.size() >= 12, name, std::to_string(all_targets.size()) + " distinct methods called");
  double change_rate = calls > 0 ? static_cast<double>(changes) / static_cast<double>(calls) : 0.0;
  std::string rate = std::to_string(static_cast<int>(change_rate * 100)) + "% target changes";
  if (name.find("sorted") != std::string::npos) {
    check(change_rate < 0.10, name, rate + ", under 10% when sorted");
  } else if (name.find("random") != std::string::npos) {
    check(change_rate > 0.60 && change_rate < 0.95, name, rate + ", 60% to 95% when random");
  } else {
    check(change_rate > 0.95, name, rate + ", over 95% when interleaved");
  }

  // The list walk loads each next pointer through the pointer it replaces
  if (name.find("list") != std::string::npos) {
    std::map<uint64_t, unsigned> self_links;
    for (const Retired& record : retired) {
      const Decoded& decoded = record.decoded;
      if (decoded.is_load && decoded.memory_bytes == 8 && !decoded.is_float && decoded.rd == decoded.rs1 &&
          decoded.immediate == 16) {
        self_links[record.pc]++;
      }
    }
    unsigned best = 0;
    for (const auto& entry : self_links) {
      best = std::max(best, entry.second);
    }
    check(best >= 1900, name, "next-pointer load through its own base " + std::to_string(best) + " times");
  }
}

void check_straddle(const std::string& name, const std::vector<Retired>& retired)
{
  std::map<ControlClass, unsigned> straddling;
  for (const Retired& record : retired) {
    if (record.length == 4 && (record.pc & 31) == 30) {
      straddling[record.decoded.control]++;
    }
  }
  for (ControlClass control :
       {ControlClass::indirect_call, ControlClass::jalr, ControlClass::ret, ControlClass::branch}) {
    check(straddling[control] >= 290, name,
          std::string("straddling ") + to_string(control) + " retired " + std::to_string(straddling[control]) +
              " times");
  }
}

void check_hostile_alias(const std::string& name, const std::vector<Retired>& retired)
{
  // Group conditional branches by their address below bit 14
  std::map<uint64_t, std::map<uint64_t, std::pair<unsigned, unsigned>>> groups;
  for (size_t i = 0; i + 1 < retired.size(); i++) {
    const Decoded& decoded = retired[i].decoded;
    if (decoded.control != ControlClass::branch) {
      continue;
    }
    auto& outcome = groups[retired[i].pc & 0x3fff][retired[i].pc];
    (retired[i + 1].pc == decoded.target ? outcome.first : outcome.second)++;
  }
  size_t best_size = 0;
  bool mixed = false;
  unsigned taken = 0;
  unsigned total = 0;
  for (const auto& group : groups) {
    if (group.second.size() <= best_size) {
      continue;
    }
    best_size = group.second.size();
    mixed = true;
    taken = 0;
    total = 0;
    for (const auto& branch : group.second) {
      mixed = mixed && branch.second.first > 0 && branch.second.second > 0;
      taken += branch.second.first;
      total += branch.second.first + branch.second.second;
    }
  }
  check(best_size >= 16, name, std::to_string(best_size) + " branches share their low 14 address bits");
  check(mixed, name, "every aliasing branch goes both ways");
  check(total > 0 && taken * 10 > total * 3 && taken * 10 < total * 7, name,
        "aliasing branches taken " + std::to_string(taken) + " of " + std::to_string(total) + " times");
}

void check_program(const std::string& directory, const std::string& name)
{
  std::string elf = directory + "/" + name + ".elf";
  std::string log = directory + "/" + name + ".log";
  std::printf("test_commit_log: checking %s\n", name.c_str());

  ProgramTrace trace;
  std::vector<Retired> full;
  try {
    trace = chj::trace::load_program(elf, log);
    full = chj::trace::read_commit_log(log);
  } catch (const std::exception& error) {
    check(false, name, std::string("load: ") + error.what());
    return;
  }
  const std::vector<Retired>& retired = trace.retired;

  // Window and exit
  check(trace.exit_code == 0, name, "exit code " + std::to_string(trace.exit_code));
  check(trace.boot_records > 0 && trace.boot_records < 16, name,
        std::to_string(trace.boot_records) + " boot ROM records dropped");
  check(retired.size() >= MIN_INSTRUCTIONS && retired.size() <= MAX_INSTRUCTIONS, name,
        std::to_string(retired.size()) + " program instructions retired");

  // Spike's own instret against the record count
  uint64_t read_instret = trace.image.symbol("read_instret");
  auto reader =
      std::find_if(full.begin(), full.end(), [&](const Retired& record) { return record.pc == read_instret; });
  bool instret_found = reader != full.end() && reader->rd.valid;
  uint64_t position = static_cast<uint64_t>(reader - full.begin());
  check(instret_found && reader->rd.value == position, name,
        "minstret " + (instret_found ? std::to_string(reader->rd.value) : std::string("missing")) + " equals " +
            std::to_string(position) + " records before its read");

  // Program records against the ELF
  size_t outside_text = 0;
  size_t wrong_bits = 0;
  size_t wrong_privilege = 0;
  for (const Retired& record : retired) {
    if (!trace.image.in_text(record.pc)) {
      outside_text++;
    } else if (trace.image.memory.fetch_instruction(record.pc) != record.bits) {
      wrong_bits++;
    }
    wrong_privilege += record.privilege != MACHINE_MODE ? 1 : 0;
  }
  check(outside_text == 0, name, std::to_string(outside_text) + " records outside the text section");
  check(wrong_bits == 0, name, std::to_string(wrong_bits) + " records whose bits differ from the memory image");
  check(wrong_privilege == 0, name, std::to_string(wrong_privilege) + " records outside machine mode");

  // Architectural replay
  size_t checked_loads = 0;
  std::string mismatch = replay(full, trace.image, checked_loads);
  check(mismatch.empty(), name, mismatch.empty() ? "replay of every address, value and next pc" : mismatch);
  total_checked_loads += checked_loads;

  // Program-specific checks
  if (name == "loop_kernel") {
    check_loop_kernel(name, retired);
  } else if (name == "nested_loops") {
    check_nested_loops(name, retired);
  } else if (name == "jump_table") {
    check_jump_table(name, retired, trace.image);
  } else if (name == "recursion") {
    check_recursion(name, retired);
  } else if (name == "call_return") {
    check_call_return(name, retired);
  } else if (name.rfind("vcall_", 0) == 0) {
    check_vcall(name, retired);
  } else if (name == "straddle") {
    check_straddle(name, retired);
  } else if (name == "hostile_alias") {
    check_hostile_alias(name, retired);
  }
}

}  // namespace

int main(int argc, char** argv)
{
  if (argc != 2) {
    std::fprintf(stderr, "usage: %s CASES_BUILD_DIR\n", argv[0]);
    return 2;
  }
  for (const std::string& name : PROGRAMS) {
    check_program(argv[1], name);
  }
  check(total_checked_loads >= 10000, "all programs",
        std::to_string(total_checked_loads) + " loaded values matched the memory image");
  std::printf("test_commit_log: %u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
