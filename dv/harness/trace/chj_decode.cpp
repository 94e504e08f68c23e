// RV64GC control-flow and memory decoder
#include "chj_trace.h"

namespace chj::trace {

namespace {

constexpr uint32_t OPCODE_LOAD = 0x03;
constexpr uint32_t OPCODE_LOAD_FP = 0x07;
constexpr uint32_t OPCODE_STORE = 0x23;
constexpr uint32_t OPCODE_STORE_FP = 0x27;
constexpr uint32_t OPCODE_BRANCH = 0x63;
constexpr uint32_t OPCODE_JALR = 0x67;
constexpr uint32_t OPCODE_JAL = 0x6f;

uint32_t field(uint32_t bits, unsigned high, unsigned low)
{
  return (bits >> low) & ((1u << (high - low + 1)) - 1);
}

int64_t sign_extend(uint64_t value, unsigned width)
{
  uint64_t sign = 1ull << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

bool is_link(uint32_t reg)
{
  return reg == 1 || reg == 5;
}

// Classify a jalr from its link and base registers
ControlClass jalr_class(uint32_t rd, uint32_t rs1)
{
  if (is_link(rd)) {
    return ControlClass::indirect_call;
  }
  if (rd == 0 && is_link(rs1)) {
    return ControlClass::ret;
  }
  return ControlClass::jalr;
}

void set_direct(Decoded& decoded, ControlClass control, uint64_t pc, int64_t offset)
{
  decoded.control = control;
  decoded.direct = true;
  decoded.target = pc + static_cast<uint64_t>(offset);
}

void set_memory(Decoded& decoded, bool store, unsigned bytes, uint32_t data_reg, uint32_t base, int32_t offset)
{
  decoded.is_load = !store;
  decoded.is_store = store;
  decoded.memory_bytes = bytes;
  decoded.rs1 = static_cast<uint8_t>(base);
  decoded.immediate = offset;
  if (store) {
    decoded.rs2 = static_cast<uint8_t>(data_reg);
  } else {
    decoded.rd = static_cast<uint8_t>(data_reg);
  }
}

void decode_full(uint32_t bits, uint64_t pc, Decoded& decoded)
{
  uint32_t opcode = field(bits, 6, 0);
  uint32_t rd = field(bits, 11, 7);
  uint32_t funct3 = field(bits, 14, 12);
  uint32_t rs1 = field(bits, 19, 15);
  uint32_t rs2 = field(bits, 24, 20);
  int32_t i_immediate = static_cast<int32_t>(sign_extend(field(bits, 31, 20), 12));
  int32_t s_immediate = static_cast<int32_t>(sign_extend((field(bits, 31, 25) << 5) | field(bits, 11, 7), 12));

  switch (opcode) {
    case OPCODE_BRANCH: {
      if (funct3 == 2 || funct3 == 3) {
        return;
      }
      uint32_t offset = (field(bits, 31, 31) << 12) | (field(bits, 7, 7) << 11) | (field(bits, 30, 25) << 5) |
                        (field(bits, 11, 8) << 1);
      set_direct(decoded, ControlClass::branch, pc, sign_extend(offset, 13));
      decoded.rs1 = static_cast<uint8_t>(rs1);
      decoded.rs2 = static_cast<uint8_t>(rs2);
      return;
    }
    case OPCODE_JAL: {
      uint32_t offset = (field(bits, 31, 31) << 20) | (field(bits, 19, 12) << 12) | (field(bits, 20, 20) << 11) |
                        (field(bits, 30, 21) << 1);
      set_direct(decoded, is_link(rd) ? ControlClass::call : ControlClass::jal, pc, sign_extend(offset, 21));
      decoded.rd = static_cast<uint8_t>(rd);
      return;
    }
    case OPCODE_JALR:
      if (funct3 != 0) {
        return;
      }
      decoded.control = jalr_class(rd, rs1);
      decoded.rd = static_cast<uint8_t>(rd);
      decoded.rs1 = static_cast<uint8_t>(rs1);
      decoded.immediate = i_immediate;
      return;
    case OPCODE_LOAD: {
      static const unsigned bytes[8] = {1, 2, 4, 8, 1, 2, 4, 0};
      if (bytes[funct3] == 0) {
        return;
      }
      set_memory(decoded, false, bytes[funct3], rd, rs1, i_immediate);
      decoded.is_unsigned = funct3 >= 4;
      return;
    }
    case OPCODE_LOAD_FP:
      if (funct3 == 2 || funct3 == 3) {
        set_memory(decoded, false, funct3 == 2 ? 4 : 8, rd, rs1, i_immediate);
        decoded.is_float = true;
      }
      return;
    case OPCODE_STORE:
      if (funct3 <= 3) {
        set_memory(decoded, true, 1u << funct3, rs2, rs1, s_immediate);
      }
      return;
    case OPCODE_STORE_FP:
      if (funct3 == 2 || funct3 == 3) {
        set_memory(decoded, true, funct3 == 2 ? 4 : 8, rs2, rs1, s_immediate);
        decoded.is_float = true;
      }
      return;
    default:
      return;
  }
}

void decode_compressed(uint32_t bits, uint64_t pc, Decoded& decoded)
{
  uint32_t quadrant = field(bits, 1, 0);
  uint32_t funct3 = field(bits, 15, 13);
  uint32_t rd_full = field(bits, 11, 7);
  uint32_t rs2_full = field(bits, 6, 2);
  uint32_t rd_prime = field(bits, 4, 2) + 8;
  uint32_t rs1_prime = field(bits, 9, 7) + 8;

  // Offsets of the register-based loads and stores
  int32_t word_offset = static_cast<int32_t>((field(bits, 12, 10) << 3) | (field(bits, 6, 6) << 2) |
                                             (field(bits, 5, 5) << 6));
  int32_t double_offset = static_cast<int32_t>((field(bits, 12, 10) << 3) | (field(bits, 6, 5) << 6));

  if (quadrant == 0) {
    switch (funct3) {
      case 1:
        set_memory(decoded, false, 8, rd_prime, rs1_prime, double_offset);
        decoded.is_float = true;
        return;
      case 2:
        set_memory(decoded, false, 4, rd_prime, rs1_prime, word_offset);
        return;
      case 3:
        set_memory(decoded, false, 8, rd_prime, rs1_prime, double_offset);
        return;
      case 5:
        set_memory(decoded, true, 8, rd_prime, rs1_prime, double_offset);
        decoded.is_float = true;
        return;
      case 6:
        set_memory(decoded, true, 4, rd_prime, rs1_prime, word_offset);
        return;
      case 7:
        set_memory(decoded, true, 8, rd_prime, rs1_prime, double_offset);
        return;
      default:
        return;
    }
  }

  if (quadrant == 1) {
    if (funct3 == 5) {
      uint32_t offset = (field(bits, 12, 12) << 11) | (field(bits, 11, 11) << 4) | (field(bits, 10, 9) << 8) |
                        (field(bits, 8, 8) << 10) | (field(bits, 7, 7) << 6) | (field(bits, 6, 6) << 7) |
                        (field(bits, 5, 3) << 1) | (field(bits, 2, 2) << 5);
      set_direct(decoded, ControlClass::jal, pc, sign_extend(offset, 12));
      return;
    }
    if (funct3 == 6 || funct3 == 7) {
      uint32_t offset = (field(bits, 12, 12) << 8) | (field(bits, 11, 10) << 3) | (field(bits, 6, 5) << 6) |
                        (field(bits, 4, 3) << 1) | (field(bits, 2, 2) << 5);
      set_direct(decoded, ControlClass::branch, pc, sign_extend(offset, 9));
      decoded.rs1 = static_cast<uint8_t>(rs1_prime);
      return;
    }
    return;
  }

  if (quadrant == 2) {
    // Stack-pointer-based offsets
    int32_t word_sp_load = static_cast<int32_t>((field(bits, 12, 12) << 5) | (field(bits, 6, 4) << 2) |
                                                (field(bits, 3, 2) << 6));
    int32_t double_sp_load = static_cast<int32_t>((field(bits, 12, 12) << 5) | (field(bits, 6, 5) << 3) |
                                                  (field(bits, 4, 2) << 6));
    int32_t word_sp_store = static_cast<int32_t>((field(bits, 12, 9) << 2) | (field(bits, 8, 7) << 6));
    int32_t double_sp_store = static_cast<int32_t>((field(bits, 12, 10) << 3) | (field(bits, 9, 7) << 6));

    switch (funct3) {
      case 1:
        set_memory(decoded, false, 8, rd_full, 2, double_sp_load);
        decoded.is_float = true;
        return;
      case 2:
        if (rd_full != 0) {
          set_memory(decoded, false, 4, rd_full, 2, word_sp_load);
        }
        return;
      case 3:
        if (rd_full != 0) {
          set_memory(decoded, false, 8, rd_full, 2, double_sp_load);
        }
        return;
      case 4:
        // c.jr and c.jalr; c.mv, c.add and c.ebreak are not control flow
        if (rs2_full == 0 && rd_full != 0) {
          uint32_t link = field(bits, 12, 12) ? 1 : 0;
          decoded.control = jalr_class(link, rd_full);
          decoded.rd = static_cast<uint8_t>(link);
          decoded.rs1 = static_cast<uint8_t>(rd_full);
          decoded.immediate = 0;
        }
        return;
      case 5:
        set_memory(decoded, true, 8, rs2_full, 2, double_sp_store);
        decoded.is_float = true;
        return;
      case 6:
        set_memory(decoded, true, 4, rs2_full, 2, word_sp_store);
        return;
      case 7:
        set_memory(decoded, true, 8, rs2_full, 2, double_sp_store);
        return;
      default:
        return;
    }
  }
}

}  // namespace

const char* to_string(ControlClass control)
{
  switch (control) {
    case ControlClass::none:
      return "none";
    case ControlClass::branch:
      return "branch";
    case ControlClass::jal:
      return "jal";
    case ControlClass::jalr:
      return "jalr";
    case ControlClass::call:
      return "call";
    case ControlClass::ret:
      return "return";
    case ControlClass::indirect_call:
      return "indirect_call";
  }
  return "unknown";
}

unsigned instruction_length(uint32_t bits)
{
  return (bits & 3) == 3 ? 4 : 2;
}

Decoded decode(uint32_t bits, uint64_t pc)
{
  Decoded decoded;
  decoded.length = instruction_length(bits);
  if (decoded.length == 4) {
    decode_full(bits, pc, decoded);
  } else {
    decode_compressed(bits & 0xffff, pc, decoded);
  }
  return decoded;
}

}  // namespace chj::trace
