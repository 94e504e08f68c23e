// Chojnice-BPU port values for one cycle
#pragma once

#include <array>
#include <cstdint>

namespace chj {

constexpr int kThreads = 2;
constexpr int kRetireLanes = 2;
constexpr int kSnoopLanes = 2;

enum BrType : uint8_t {
  kBrNone = 0,
  kBrCond = 1,
  kBrJal = 2,
  kBrJalr = 3,
  kBrCall = 4,
  kBrRet = 5,
  kBrIcall = 6
};

enum RedirKind : uint8_t { kRedirMispredict = 0, kRedirReplay = 1, kRedirStart = 2 };

enum Mode : uint8_t { kModeSingle = 0, kModeShared = 1, kModePart = 2 };

struct RedirectIn {
  bool valid = false;
  uint8_t kind = kRedirMispredict;  // execute redirect only
  uint8_t tid = 0;
  uint16_t fsn = 0;
  uint8_t slot = 0;
  uint8_t type = kBrNone;
  bool rvc = false;
  bool taken = false;
  uint64_t pc = 0;  // halfword address VA[38:1]
  uint8_t priv = 0;  // execute redirect only
  uint16_t asid = 0;  // execute redirect only
};

struct RetireIn {
  bool valid = false;
  uint8_t tid = 0;
  uint16_t fsn = 0;
  uint8_t slot = 0;
  uint8_t type = kBrNone;
  bool rvc = false;
  bool taken = false;
  uint64_t target = 0;  // halfword address
  bool block_end = false;
};

struct SnoopIn {
  bool valid = false;
  uint8_t tid = 0;
  uint16_t fsn = 0;
  uint64_t pc = 0;  // halfword address
  uint64_t addr = 0;
  uint16_t imm = 0;  // 12 bits
  uint8_t size = 0;
  uint64_t value = 0;
};

struct PortsIn {
  bool rst_n = false;
  bool fetch_ready = false;
  std::array<bool, kThreads> icache_stall{};
  RedirectIn pd_redirect;
  RedirectIn ex_redirect;
  std::array<RetireIn, kRetireLanes> retire{};
  std::array<SnoopIn, kSnoopLanes> snoop{};
  bool pcl_req_ready = false;
  bool pcl_rsp_valid = false;
  uint8_t pcl_rsp_tag = 0;
  uint8_t pcl_rsp_status = 0;
  uint64_t pcl_rsp_data = 0;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
};

struct FetchOut {
  bool valid = false;
  uint8_t tid = 0;
  uint16_t fsn = 0;
  uint64_t pc = 0;
  uint8_t len = 0;
  bool taken = false;
  uint8_t end_slot = 0;
  uint8_t end_type = kBrNone;
  uint64_t next_pc = 0;
};

struct PclReqOut {
  bool valid = false;
  uint8_t tag = 0;
  uint8_t tid = 0;
  uint8_t priv = 0;
  uint16_t asid = 0;
  uint64_t addr = 0;  // doubleword address VA[63:3]
};

struct PortsOut {
  FetchOut fetch;
  PclReqOut pcl_req;
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
};

}  // namespace chj
