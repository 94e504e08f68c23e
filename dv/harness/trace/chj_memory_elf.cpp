// Sparse memory and ELF64 loader
#include <cstdio>
#include <cstring>
#include <fstream>
#include <stdexcept>

#include "chj_trace.h"

namespace chj::trace {

namespace {

constexpr uint16_t ELF_MACHINE_RISCV = 243;
constexpr uint32_t PT_LOAD = 1;
constexpr uint32_t SHT_SYMTAB = 2;
constexpr uint64_t SHF_ALLOC = 0x2;
constexpr uint64_t SHF_EXECINSTR = 0x4;
constexpr uint8_t STB_GLOBAL = 1;

std::string hex(uint64_t value)
{
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// Read little-endian fields out of the file image
class Reader {
 public:
  Reader(const std::vector<uint8_t>& data, const std::string& path) : data_(data), path_(path) {}

  uint64_t field(uint64_t offset, unsigned size) const
  {
    check(offset, size);
    uint64_t value = 0;
    for (unsigned i = 0; i < size; i++) {
      value |= static_cast<uint64_t>(data_[offset + i]) << (8 * i);
    }
    return value;
  }

  void check(uint64_t offset, uint64_t size) const
  {
    if (offset > data_.size() || size > data_.size() - offset) {
      throw std::runtime_error(path_ + ": truncated ELF file");
    }
  }

  std::string string_at(uint64_t offset) const
  {
    check(offset, 1);
    std::string text;
    while (offset < data_.size() && data_[offset] != 0) {
      text.push_back(static_cast<char>(data_[offset++]));
    }
    return text;
  }

 private:
  const std::vector<uint8_t>& data_;
  const std::string& path_;
};

}  // namespace

// Memory

bool Memory::mapped(uint64_t address) const
{
  return pages_.count(address / PAGE_BYTES) != 0;
}

void Memory::map(uint64_t address, uint64_t size)
{
  if (size == 0) {
    return;
  }
  for (uint64_t page = address / PAGE_BYTES; page <= (address + size - 1) / PAGE_BYTES; page++) {
    page_for_write(page * PAGE_BYTES);
  }
}

Memory::Page& Memory::page_for_write(uint64_t address)
{
  auto [entry, added] = pages_.try_emplace(address / PAGE_BYTES);
  if (added) {
    entry->second.fill(0);
  }
  return entry->second;
}

const Memory::Page& Memory::page_for_read(uint64_t address) const
{
  auto entry = pages_.find(address / PAGE_BYTES);
  if (entry == pages_.end()) {
    throw std::out_of_range("read of unmapped address " + hex(address));
  }
  return entry->second;
}

uint64_t Memory::read(uint64_t address, unsigned size) const
{
  if (size < 1 || size > 8) {
    throw std::invalid_argument("memory read size must be 1 to 8 bytes");
  }
  uint64_t value = 0;
  for (unsigned i = 0; i < size; i++) {
    uint64_t byte_address = address + i;
    value |= static_cast<uint64_t>(page_for_read(byte_address)[byte_address % PAGE_BYTES]) << (8 * i);
  }
  return value;
}

void Memory::write(uint64_t address, unsigned size, uint64_t value)
{
  if (size < 1 || size > 8) {
    throw std::invalid_argument("memory write size must be 1 to 8 bytes");
  }
  for (unsigned i = 0; i < size; i++) {
    uint64_t byte_address = address + i;
    page_for_write(byte_address)[byte_address % PAGE_BYTES] = static_cast<uint8_t>(value >> (8 * i));
  }
}

void Memory::write_bytes(uint64_t address, const uint8_t* data, size_t count)
{
  for (size_t i = 0; i < count; i++) {
    page_for_write(address + i)[(address + i) % PAGE_BYTES] = data[i];
  }
}

uint16_t Memory::fetch_halfword(uint64_t address) const
{
  if (address & 1) {
    throw std::invalid_argument("misaligned fetch at " + hex(address));
  }
  return static_cast<uint16_t>(read(address, 2));
}

uint32_t Memory::fetch_instruction(uint64_t address) const
{
  uint32_t bits = fetch_halfword(address);
  if (instruction_length(bits) == 4) {
    bits |= static_cast<uint32_t>(fetch_halfword(address + 2)) << 16;
  }
  return bits;
}

// ELF image

bool ElfImage::in_text(uint64_t address) const
{
  for (const ElfSection& section : sections) {
    if (section.executable && address >= section.address && address - section.address < section.size) {
      return true;
    }
  }
  return false;
}

bool ElfImage::has_symbol(const std::string& name) const
{
  return symbols.count(name) != 0;
}

uint64_t ElfImage::symbol(const std::string& name) const
{
  auto entry = symbols.find(name);
  if (entry == symbols.end()) {
    throw std::runtime_error("symbol " + name + " not found");
  }
  return entry->second;
}

ElfImage load_elf(const std::string& path)
{
  // Read the whole file
  std::ifstream input(path, std::ios::binary);
  if (!input) {
    throw std::runtime_error(path + ": cannot open");
  }
  std::vector<uint8_t> data((std::istreambuf_iterator<char>(input)), std::istreambuf_iterator<char>());
  Reader reader(data, path);

  // Check the identification
  reader.check(0, 64);
  if (std::memcmp(data.data(), "\x7f" "ELF", 4) != 0) {
    throw std::runtime_error(path + ": not an ELF file");
  }
  if (data[4] != 2 || data[5] != 1) {
    throw std::runtime_error(path + ": not a little-endian ELF64 file");
  }
  if (reader.field(18, 2) != ELF_MACHINE_RISCV) {
    throw std::runtime_error(path + ": not a RISC-V ELF file");
  }

  ElfImage image;
  image.entry = reader.field(24, 8);
  uint64_t program_offset = reader.field(32, 8);
  uint64_t section_offset = reader.field(40, 8);
  uint64_t program_entry_size = reader.field(54, 2);
  uint64_t program_count = reader.field(56, 2);
  uint64_t section_entry_size = reader.field(58, 2);
  uint64_t section_count = reader.field(60, 2);
  uint64_t section_names_index = reader.field(62, 2);

  // Load the segments
  for (uint64_t index = 0; index < program_count; index++) {
    uint64_t header = program_offset + index * program_entry_size;
    if (reader.field(header, 4) != PT_LOAD) {
      continue;
    }
    uint64_t file_offset = reader.field(header + 8, 8);
    uint64_t physical_address = reader.field(header + 24, 8);
    uint64_t file_size = reader.field(header + 32, 8);
    uint64_t memory_size = reader.field(header + 40, 8);
    if (file_size > memory_size) {
      throw std::runtime_error(path + ": segment file size exceeds its memory size");
    }
    reader.check(file_offset, file_size);
    image.memory.write_bytes(physical_address, data.data() + file_offset, file_size);
    std::vector<uint8_t> zeros(memory_size - file_size, 0);
    image.memory.write_bytes(physical_address + file_size, zeros.data(), zeros.size());
  }

  // Read the section table and its names
  if (section_count == 0 || section_names_index >= section_count) {
    return image;
  }
  auto section_field = [&](uint64_t index, uint64_t offset, unsigned size) {
    return reader.field(section_offset + index * section_entry_size + offset, size);
  };
  uint64_t names_offset = section_field(section_names_index, 24, 8);
  for (uint64_t index = 0; index < section_count; index++) {
    ElfSection section;
    uint64_t flags = section_field(index, 8, 8);
    section.name = reader.string_at(names_offset + section_field(index, 0, 4));
    section.address = section_field(index, 16, 8);
    section.size = section_field(index, 32, 8);
    section.allocated = (flags & SHF_ALLOC) != 0;
    section.executable = (flags & SHF_EXECINSTR) != 0;
    image.sections.push_back(section);
  }

  // Read the symbol table, preferring global names over local ones
  for (uint64_t index = 0; index < section_count; index++) {
    if (section_field(index, 4, 4) != SHT_SYMTAB) {
      continue;
    }
    uint64_t table_offset = section_field(index, 24, 8);
    uint64_t table_size = section_field(index, 32, 8);
    uint64_t entry_size = section_field(index, 56, 8);
    uint64_t strings_index = section_field(index, 40, 4);
    if (entry_size == 0 || strings_index >= section_count) {
      throw std::runtime_error(path + ": malformed symbol table");
    }
    uint64_t strings_offset = section_field(strings_index, 24, 8);
    std::unordered_map<std::string, bool> global_names;
    for (uint64_t symbol = 0; symbol < table_size / entry_size; symbol++) {
      uint64_t entry = table_offset + symbol * entry_size;
      std::string name = reader.string_at(strings_offset + reader.field(entry, 4));
      if (name.empty()) {
        continue;
      }
      bool global = (reader.field(entry + 4, 1) >> 4) == STB_GLOBAL;
      uint64_t value = reader.field(entry + 8, 8);
      auto known = global_names.find(name);
      if (known == global_names.end() || (global && !known->second)) {
        image.symbols[name] = value;
        global_names[name] = global;
      }
    }
  }
  return image;
}

}  // namespace chj::trace
