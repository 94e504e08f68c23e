// Decoder check against objdump
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "chj_trace.h"

using chj::trace::ControlClass;
using chj::trace::Decoded;

namespace {

struct Expected {
  ControlClass control = ControlClass::none;
  bool direct = false;
  uint64_t target = 0;
  bool check_jalr = false;
  unsigned rd = 0;
  unsigned rs1 = 0;
  int immediate = 0;
  bool is_load = false;
  bool is_store = false;
  bool is_float = false;
  bool is_unsigned = false;
  unsigned bytes = 0;
  unsigned data_reg = 0;
};

struct MemoryForm {
  bool store;
  unsigned bytes;
  bool is_float;
  bool is_unsigned;
};

const std::map<std::string, MemoryForm> MEMORY_FORMS = {
    {"lb", {false, 1, false, false}},     {"lh", {false, 2, false, false}},     {"lw", {false, 4, false, false}},
    {"ld", {false, 8, false, false}},     {"lbu", {false, 1, false, true}},     {"lhu", {false, 2, false, true}},
    {"lwu", {false, 4, false, true}},     {"flw", {false, 4, true, false}},     {"fld", {false, 8, true, false}},
    {"c.lw", {false, 4, false, false}},   {"c.ld", {false, 8, false, false}},   {"c.fld", {false, 8, true, false}},
    {"c.lwsp", {false, 4, false, false}}, {"c.ldsp", {false, 8, false, false}}, {"c.fldsp", {false, 8, true, false}},
    {"sb", {true, 1, false, false}},      {"sh", {true, 2, false, false}},      {"sw", {true, 4, false, false}},
    {"sd", {true, 8, false, false}},      {"fsw", {true, 4, true, false}},      {"fsd", {true, 8, true, false}},
    {"c.sw", {true, 4, false, false}},    {"c.sd", {true, 8, false, false}},    {"c.fsd", {true, 8, true, false}},
    {"c.swsp", {true, 4, false, false}},  {"c.sdsp", {true, 8, false, false}},  {"c.fsdsp", {true, 8, true, false}},
};

const std::set<std::string> BRANCHES = {"beq", "bne", "blt", "bge", "bltu", "bgeu", "c.beqz", "c.bnez"};

// Every form that must have been checked at least once
const std::vector<std::string> REQUIRED = {
    "beq",    "bne",    "blt",     "bge",    "bltu",   "bgeu",   "c.beqz", "c.bnez", "jal",  "c.j",
    "jalr",   "c.jr",   "c.jalr",  "lb",     "lh",     "lw",     "ld",     "lbu",    "lhu",  "lwu",
    "flw",    "fld",    "c.lw",    "c.ld",   "c.fld",  "c.lwsp", "c.ldsp", "c.fldsp", "sb",  "sh",
    "sw",     "sd",     "fsw",     "fsd",    "c.sw",   "c.sd",   "c.fsd",  "c.swsp", "c.sdsp", "c.fsdsp",
    "c.mv",   "c.add",  "c.ebreak", "amoadd.d", "lr.d",
};

bool is_link(unsigned reg)
{
  return reg == 1 || reg == 5;
}

ControlClass jalr_class(unsigned rd, unsigned rs1)
{
  if (is_link(rd)) {
    return ControlClass::indirect_call;
  }
  if (rd == 0 && is_link(rs1)) {
    return ControlClass::ret;
  }
  return ControlClass::jalr;
}

std::vector<std::string> split_operands(const std::string& text)
{
  std::vector<std::string> operands;
  std::string current;
  for (char c : text) {
    if (c == ',') {
      operands.push_back(current);
      current.clear();
    } else {
      current.push_back(c);
    }
  }
  if (!current.empty()) {
    operands.push_back(current);
  }
  return operands;
}

unsigned parse_register(const std::string& text)
{
  if (text.size() < 2 || (text[0] != 'x' && text[0] != 'f')) {
    throw std::runtime_error("bad register operand " + text);
  }
  return static_cast<unsigned>(std::stoul(text.substr(1)));
}

// "imm(xN)" into offset and base
void parse_memory_operand(const std::string& text, int& offset, unsigned& base)
{
  size_t open = text.find('(');
  size_t close = text.find(')');
  if (open == std::string::npos || close == std::string::npos) {
    throw std::runtime_error("bad memory operand " + text);
  }
  offset = open == 0 ? 0 : std::stoi(text.substr(0, open));
  base = parse_register(text.substr(open + 1, close - open - 1));
}

uint64_t parse_target(const std::string& text)
{
  return std::stoull(text.substr(0, text.find(' ')), nullptr, 16);
}

// Work out what the decoder must say from objdump's mnemonic and operands
Expected expected_for(const std::string& mnemonic, const std::string& operand_text)
{
  Expected expected;
  std::vector<std::string> operands = split_operands(operand_text);

  if (BRANCHES.count(mnemonic)) {
    expected.control = ControlClass::branch;
    expected.direct = true;
    expected.target = parse_target(operands.back());
  } else if (mnemonic == "jal") {
    unsigned rd = parse_register(operands.at(0));
    expected.control = is_link(rd) ? ControlClass::call : ControlClass::jal;
    expected.direct = true;
    expected.target = parse_target(operands.at(1));
  } else if (mnemonic == "c.j") {
    expected.control = ControlClass::jal;
    expected.direct = true;
    expected.target = parse_target(operands.at(0));
  } else if (mnemonic == "jalr") {
    expected.rd = parse_register(operands.at(0));
    parse_memory_operand(operands.at(1), expected.immediate, expected.rs1);
    expected.control = jalr_class(expected.rd, expected.rs1);
    expected.check_jalr = true;
  } else if (mnemonic == "c.jr" || mnemonic == "c.jalr") {
    expected.rd = mnemonic == "c.jalr" ? 1 : 0;
    expected.rs1 = parse_register(operands.at(0));
    expected.control = jalr_class(expected.rd, expected.rs1);
    expected.check_jalr = true;
  } else if (MEMORY_FORMS.count(mnemonic)) {
    const MemoryForm& form = MEMORY_FORMS.at(mnemonic);
    expected.is_load = !form.store;
    expected.is_store = form.store;
    expected.is_float = form.is_float;
    expected.is_unsigned = form.is_unsigned;
    expected.bytes = form.bytes;
    expected.data_reg = parse_register(operands.at(0));
    parse_memory_operand(operands.at(1), expected.immediate, expected.rs1);
  }
  return expected;
}

std::string compare(const Decoded& decoded, const Expected& expected, unsigned length)
{
  std::ostringstream errors;
  if (decoded.length != length) {
    errors << " length " << decoded.length << " expected " << length;
  }
  if (decoded.control != expected.control) {
    errors << " class " << to_string(decoded.control) << " expected " << to_string(expected.control);
  }
  if (decoded.direct != expected.direct || (expected.direct && decoded.target != expected.target)) {
    errors << " target 0x" << std::hex << decoded.target << " expected 0x" << expected.target << std::dec;
  }
  if (expected.check_jalr && (decoded.rd != expected.rd || decoded.rs1 != expected.rs1 ||
                              decoded.immediate != expected.immediate)) {
    errors << " jalr operands " << unsigned(decoded.rd) << "," << decoded.immediate << "(" << unsigned(decoded.rs1)
           << ")";
  }
  if (decoded.is_load != expected.is_load || decoded.is_store != expected.is_store) {
    errors << " load/store " << decoded.is_load << decoded.is_store << " expected " << expected.is_load
           << expected.is_store;
  }
  if (expected.is_load || expected.is_store) {
    unsigned data_reg = expected.is_load ? decoded.rd : decoded.rs2;
    if (decoded.memory_bytes != expected.bytes || decoded.immediate != expected.immediate ||
        decoded.rs1 != expected.rs1 || data_reg != expected.data_reg || decoded.is_float != expected.is_float ||
        decoded.is_unsigned != expected.is_unsigned) {
      errors << " access " << decoded.memory_bytes << " bytes " << decoded.immediate << "(" << unsigned(decoded.rs1)
             << ") data " << data_reg << " float " << decoded.is_float << " unsigned " << decoded.is_unsigned;
    }
  }
  return errors.str();
}

}  // namespace

int main(int argc, char** argv)
{
  if (argc < 3) {
    std::fprintf(stderr, "usage: %s OBJDUMP FILE...\n", argv[0]);
    return 2;
  }
  std::string objdump = argv[1];
  unsigned passed = 0;
  unsigned failed = 0;
  std::map<std::string, unsigned> seen;

  for (int file_index = 2; file_index < argc; file_index++) {
    std::string file = argv[file_index];
    std::string command = objdump + " -d -M no-aliases,numeric '" + file + "'";
    std::unique_ptr<FILE, int (*)(FILE*)> pipe(popen(command.c_str(), "r"), pclose);
    if (!pipe) {
      std::fprintf(stderr, "test_decode: cannot run %s\n", command.c_str());
      return 1;
    }

    // Compare every instruction line
    unsigned file_checked = 0;
    unsigned file_failed = 0;
    unsigned skipped = 0;
    char buffer[1024];
    while (std::fgets(buffer, sizeof(buffer), pipe.get())) {
      std::string line(buffer);
      if (!line.empty() && line.back() == '\n') {
        line.pop_back();
      }
      size_t colon = line.find(":\t");
      if (colon == std::string::npos || line.find_first_not_of(" 0123456789abcdef") != colon) {
        continue;
      }
      std::vector<std::string> fields;
      std::stringstream stream(line.substr(colon + 2));
      std::string field;
      while (std::getline(stream, field, '\t')) {
        fields.push_back(field);
      }
      if (fields.size() < 2) {
        continue;
      }
      std::string hex = fields[0].substr(0, fields[0].find(' '));
      std::string mnemonic = fields[1].substr(0, fields[1].find(' '));
      std::string operand_text = fields.size() > 2 ? fields[2] : "";
      if (mnemonic == ".insn" || (hex.size() != 4 && hex.size() != 8)) {
        skipped++;
        continue;
      }
      uint64_t address = std::stoull(line.substr(0, colon), nullptr, 16);
      uint32_t bits = static_cast<uint32_t>(std::stoul(hex, nullptr, 16));

      Expected expected;
      try {
        expected = expected_for(mnemonic, operand_text);
      } catch (const std::exception& error) {
        std::printf("FAIL %s: %s: cannot read objdump line (%s)\n", file.c_str(), line.c_str(), error.what());
        file_failed++;
        continue;
      }
      std::string errors = compare(chj::trace::decode(bits, address), expected, static_cast<unsigned>(hex.size() / 2));
      file_checked++;
      seen[mnemonic]++;
      if (!errors.empty()) {
        file_failed++;
        if (file_failed <= 20) {
          std::printf("FAIL %s: %s:%s\n", file.c_str(), line.c_str(), errors.c_str());
        }
      }
    }
    if (file_checked == 0) {
      std::printf("FAIL %s: objdump gave no instructions\n", file.c_str());
      file_failed++;
    }
    std::printf("test_decode: %s: %u instructions, %u mismatches, %u skipped\n", file.c_str(), file_checked,
                file_failed, skipped);
    if (file_failed == 0) {
      passed++;
    } else {
      failed++;
    }
  }

  // Require every form to have been exercised
  for (const std::string& mnemonic : REQUIRED) {
    if (seen[mnemonic] == 0) {
      std::printf("FAIL no instance of %s was checked\n", mnemonic.c_str());
      failed++;
    } else {
      passed++;
    }
  }

  std::printf("test_decode: %u passed, %u failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
