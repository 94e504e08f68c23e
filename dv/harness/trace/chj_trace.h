// Program traces for the testbench
#ifndef CHJ_TRACE_H
#define CHJ_TRACE_H

#include <array>
#include <cstddef>
#include <cstdint>
#include <fstream>
#include <string>
#include <unordered_map>
#include <vector>

namespace chj::trace {

// Sparse memory image

// Byte-addressable little-endian memory, allocated in 4 KiB pages on first write.
// Reads of a byte that was never written throw std::out_of_range, so a wrong-path
// fetch must check mapped() first.
class Memory {
 public:
  static constexpr uint64_t PAGE_BYTES = 4096;

  bool mapped(uint64_t address) const;
  void map(uint64_t address, uint64_t size);
  uint64_t read(uint64_t address, unsigned size) const;
  void write(uint64_t address, unsigned size, uint64_t value);
  void write_bytes(uint64_t address, const uint8_t* data, size_t count);
  uint16_t fetch_halfword(uint64_t address) const;
  uint32_t fetch_instruction(uint64_t address) const;
  size_t page_count() const { return pages_.size(); }

 private:
  using Page = std::array<uint8_t, PAGE_BYTES>;
  Page& page_for_write(uint64_t address);
  const Page& page_for_read(uint64_t address) const;

  std::unordered_map<uint64_t, Page> pages_;
};

// ELF64 loader

struct ElfSection {
  std::string name;
  uint64_t address = 0;
  uint64_t size = 0;
  bool allocated = false;
  bool executable = false;
};

struct ElfImage {
  uint64_t entry = 0;
  std::vector<ElfSection> sections;
  std::unordered_map<std::string, uint64_t> symbols;
  Memory memory;

  bool in_text(uint64_t address) const;
  bool has_symbol(const std::string& name) const;
  uint64_t symbol(const std::string& name) const;
};

// Loads every PT_LOAD segment (bss included, zero-filled), the section table and the
// symbol table of a little-endian RISC-V ELF64 file. Throws std::runtime_error.
ElfImage load_elf(const std::string& path);

// RV64GC decoder

enum class ControlClass : uint8_t {
  none,
  branch,         // conditional branch
  jal,            // jal that does not link in x1 or x5
  jalr,           // jalr that is neither a call nor a return
  call,           // jal with rd in {x1, x5}
  ret,            // jalr with rd = x0 and rs1 in {x1, x5}
  indirect_call,  // jalr with rd in {x1, x5}
};

const char* to_string(ControlClass control);

struct Decoded {
  unsigned length = 4;
  ControlClass control = ControlClass::none;

  // Static target of a conditional branch or jal
  bool direct = false;
  uint64_t target = 0;

  // Registers in the base encoding (x0..x31, or f0..f31 for floating-point data).
  // rd is the link register of jal and jalr and the destination of a load. rs1 is the
  // base of jalr, loads and stores. rs2 is the data register of a store.
  uint8_t rd = 0;
  uint8_t rs1 = 0;
  uint8_t rs2 = 0;

  // Signed 12-bit offset of jalr, loads and stores (compressed offsets expanded)
  int32_t immediate = 0;

  // Loads and stores
  bool is_load = false;
  bool is_store = false;
  bool is_float = false;     // flw, fld, fsw, fsd and their compressed forms
  bool is_unsigned = false;  // lbu, lhu, lwu
  unsigned memory_bytes = 0;
};

// Length in bytes (2 or 4) from the low bits of the first halfword
unsigned instruction_length(uint32_t bits);

// Decodes the instruction at pc. Bits above the length are ignored. Anything that is
// not a branch, jump, load or store decodes as class none.
Decoded decode(uint32_t bits, uint64_t pc);

// Spike commit log

struct RegisterWrite {
  bool valid = false;
  bool is_float = false;
  uint8_t index = 0;
  uint64_t value = 0;
};

struct CsrWrite {
  uint16_t address = 0;
  uint64_t value = 0;
};

// For a load, value is the destination register value as written (sign- or
// zero-extended, NaN-boxed for flw, 0 when rd is x0). For a store, value is the
// stored data. An AMO is given as its store and LR as a load, although the decoder
// classes neither as a load or store.
struct MemoryAccess {
  bool valid = false;
  bool is_store = false;
  uint64_t address = 0;
  uint64_t value = 0;
  unsigned size = 0;
};

struct Retired {
  unsigned hart = 0;
  unsigned privilege = 0;  // 0 user, 1 supervisor, 3 machine
  uint64_t pc = 0;
  uint32_t bits = 0;
  unsigned length = 0;
  RegisterWrite rd;
  MemoryAccess memory;
  std::vector<CsrWrite> csr_writes;
  Decoded decoded;
};

// Parses one commit record. Throws std::runtime_error on any other line.
Retired parse_commit_line(const std::string& line);

class CommitLogReader {
 public:
  explicit CommitLogReader(const std::string& path);

  // Returns false at the end of the log. Throws std::runtime_error, naming the file
  // and line, on a line that is not a commit record.
  bool next(Retired& record);
  uint64_t line_number() const { return line_number_; }

 private:
  std::string path_;
  std::ifstream input_;
  std::string line_;
  uint64_t line_number_ = 0;
};

std::vector<Retired> read_commit_log(const std::string& path);

// One program's retired stream: from the first record at the ELF entry, which drops
// Spike's boot ROM, up to and including the store to tohost, which drops the idle
// loop that runs until Spike sees the exit.
struct ProgramTrace {
  ElfImage image;
  std::vector<Retired> retired;
  size_t boot_records = 0;
  uint64_t exit_code = 0;
};

ProgramTrace load_program(const std::string& elf_path, const std::string& log_path);

}  // namespace chj::trace

#endif
