// Spike commit log reader
#include <stdexcept>
#include <string_view>

#include "chj_trace.h"

namespace chj::trace {

namespace {

constexpr uint32_t OPCODE_ATOMIC = 0x2f;

// Split a line into whitespace-separated tokens
std::vector<std::string_view> tokenize(std::string_view line)
{
  std::vector<std::string_view> tokens;
  size_t position = 0;
  while (position < line.size()) {
    while (position < line.size() && (line[position] == ' ' || line[position] == '\t' || line[position] == '\r')) {
      position++;
    }
    size_t start = position;
    while (position < line.size() && line[position] != ' ' && line[position] != '\t' && line[position] != '\r') {
      position++;
    }
    if (position > start) {
      tokens.push_back(line.substr(start, position - start));
    }
  }
  return tokens;
}

[[noreturn]] void malformed(const std::string& line, const char* reason)
{
  throw std::runtime_error(std::string("malformed commit record (") + reason + "): " + line);
}

// Parse a decimal number that makes up the whole token
bool parse_decimal(std::string_view text, uint64_t& value)
{
  if (text.empty() || text.size() > 19) {
    return false;
  }
  value = 0;
  for (char digit : text) {
    if (digit < '0' || digit > '9') {
      return false;
    }
    value = value * 10 + static_cast<uint64_t>(digit - '0');
  }
  return true;
}

// Parse "0x" and 1 to 16 hex digits; digits receives the digit count
bool parse_hex(std::string_view text, uint64_t& value, size_t& digits)
{
  if (text.size() < 3 || text.size() > 18 || text[0] != '0' || text[1] != 'x') {
    return false;
  }
  value = 0;
  for (size_t i = 2; i < text.size(); i++) {
    char digit = text[i];
    uint64_t nibble;
    if (digit >= '0' && digit <= '9') {
      nibble = static_cast<uint64_t>(digit - '0');
    } else if (digit >= 'a' && digit <= 'f') {
      nibble = static_cast<uint64_t>(digit - 'a' + 10);
    } else {
      return false;
    }
    value = (value << 4) | nibble;
  }
  digits = text.size() - 2;
  return true;
}

bool is_hex_token(std::string_view text)
{
  return text.size() >= 2 && text[0] == '0' && text[1] == 'x';
}

}  // namespace

// Record layout, one retired instruction a line:
//   core   0: 3 0x0000000080000016 (0x610c) x11 0x1122334455667788 mem 0x0000000080000058
// hart, privilege, pc, instruction bits (4 hex digits when compressed), then any of:
// "xN value", "fN value", "cA_name value" (CSR write), "mem address" for a load and
// "mem address data" for a store, where the data has two hex digits a byte.
Retired parse_commit_line(const std::string& line)
{
  std::vector<std::string_view> tokens = tokenize(line);
  Retired record;
  uint64_t value = 0;
  size_t digits = 0;

  // Header
  if (tokens.size() < 5 || tokens[0] != "core") {
    malformed(line, "no core header");
  }
  std::string_view hart = tokens[1];
  if (hart.empty() || hart.back() != ':' || !parse_decimal(hart.substr(0, hart.size() - 1), value)) {
    malformed(line, "hart");
  }
  record.hart = static_cast<unsigned>(value);
  if (!parse_decimal(tokens[2], value) || value > 3) {
    malformed(line, "privilege");
  }
  record.privilege = static_cast<unsigned>(value);
  if (!parse_hex(tokens[3], record.pc, digits)) {
    malformed(line, "pc");
  }
  std::string_view bits = tokens[4];
  if (bits.size() < 2 || bits.front() != '(' || bits.back() != ')' ||
      !parse_hex(bits.substr(1, bits.size() - 2), value, digits) || (digits != 4 && digits != 8)) {
    malformed(line, "instruction bits");
  }
  record.bits = static_cast<uint32_t>(value);
  record.length = static_cast<unsigned>(digits / 2);
  record.decoded = decode(record.bits, record.pc);
  if (record.decoded.length != record.length) {
    malformed(line, "instruction length disagrees with its encoding");
  }

  // Register, CSR and memory fields
  bool load_seen = false;
  for (size_t index = 5; index < tokens.size(); index++) {
    std::string_view name = tokens[index];
    if (name == "mem") {
      if (index + 1 >= tokens.size() || !parse_hex(tokens[index + 1], record.memory.address, digits)) {
        malformed(line, "memory address");
      }
      index++;
      record.memory.valid = true;
      if (index + 1 < tokens.size() && is_hex_token(tokens[index + 1])) {
        if (!parse_hex(tokens[index + 1], record.memory.value, digits) || (digits != 2 && digits != 4 && digits != 8 &&
                                                                             digits != 16)) {
          malformed(line, "store data");
        }
        index++;
        record.memory.is_store = true;
        record.memory.size = static_cast<unsigned>(digits / 2);
      } else {
        load_seen = true;
      }
      continue;
    }

    if (index + 1 >= tokens.size() || !parse_hex(tokens[index + 1], value, digits)) {
      malformed(line, "register value");
    }
    index++;
    uint64_t register_index = 0;
    if ((name[0] == 'x' || name[0] == 'f') && parse_decimal(name.substr(1), register_index) && register_index < 32) {
      if (!record.rd.valid) {
        record.rd.valid = true;
        record.rd.is_float = name[0] == 'f';
        record.rd.index = static_cast<uint8_t>(register_index);
        record.rd.value = value;
      }
    } else if (name[0] == 'c' && name.find('_') != std::string_view::npos) {
      uint64_t address = 0;
      if (!parse_decimal(name.substr(1, name.find('_') - 1), address) || address > 0xfff) {
        malformed(line, "CSR number");
      }
      record.csr_writes.push_back({static_cast<uint16_t>(address), value});
    } else {
      malformed(line, "unknown destination");
    }
  }

  // Complete the memory access from the decoder
  if (record.memory.valid) {
    const Decoded& decoded = record.decoded;
    unsigned size = decoded.memory_bytes;
    if (!decoded.is_load && !decoded.is_store) {
      // Atomics are the only other accesses. An AMO keeps its store side, and LR reads.
      if (record.length != 4 || (record.bits & 0x7f) != OPCODE_ATOMIC) {
        malformed(line, "memory access by an instruction that is not a load, store or atomic");
      }
      size = ((record.bits >> 12) & 7) == 2 ? 4 : 8;
    } else if (decoded.is_store != record.memory.is_store) {
      malformed(line, "memory direction disagrees with the instruction");
    }
    if (record.memory.is_store && size != record.memory.size) {
      malformed(line, "store size disagrees with the instruction");
    }
    if (!record.memory.is_store) {
      record.memory.size = size;
      record.memory.value = record.rd.valid ? record.rd.value : 0;
    }
  } else if (load_seen) {
    malformed(line, "load without an address");
  }
  return record;
}

// Streaming reader

CommitLogReader::CommitLogReader(const std::string& path) : path_(path), input_(path)
{
  if (!input_) {
    throw std::runtime_error(path + ": cannot open");
  }
}

bool CommitLogReader::next(Retired& record)
{
  while (std::getline(input_, line_)) {
    line_number_++;
    if (line_.find_first_not_of(" \t\r") == std::string::npos) {
      continue;
    }
    try {
      record = parse_commit_line(line_);
    } catch (const std::runtime_error& error) {
      throw std::runtime_error(path_ + ":" + std::to_string(line_number_) + ": " + error.what());
    }
    return true;
  }
  return false;
}

std::vector<Retired> read_commit_log(const std::string& path)
{
  CommitLogReader reader(path);
  std::vector<Retired> records;
  Retired record;
  while (reader.next(record)) {
    records.push_back(record);
  }
  return records;
}

// Program window

ProgramTrace load_program(const std::string& elf_path, const std::string& log_path)
{
  ProgramTrace trace;
  trace.image = load_elf(elf_path);
  uint64_t tohost = trace.image.symbol("tohost");

  CommitLogReader reader(log_path);
  Retired record;
  bool started = false;
  while (reader.next(record)) {
    if (!started && record.pc != trace.image.entry) {
      trace.boot_records++;
      continue;
    }
    started = true;
    trace.retired.push_back(record);
    if (record.memory.valid && record.memory.is_store && record.memory.address == tohost) {
      trace.exit_code = record.memory.value >> 1;
      return trace;
    }
  }
  throw std::runtime_error(log_path + (started ? ": no store to tohost" : ": ELF entry never reached"));
}

}  // namespace chj::trace
