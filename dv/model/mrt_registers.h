// Register file as the model sees it
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace mrt {

enum class RegAccess { kReadWrite, kReadOnly, kWriteOneClear, kWriteOnly };
enum class RegGroup { kDirect, kLoop, kTiming, kCurrentSense, kLimits, kNone };

constexpr int kGroupCount = 4;

struct RegDef {
  const char* name;
  uint32_t address;
  RegAccess access;
  uint32_t stored_mask;  // bits kept and read back
  uint32_t reset;
  RegGroup group;
};

// Register offsets the model acts on
namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kCtrl = 0x004;
constexpr uint32_t kStatus = 0x008;
constexpr uint32_t kIrqStatus = 0x00C;
constexpr uint32_t kVboot = 0x020;
constexpr uint32_t kVidTarget = 0x024;
constexpr uint32_t kRefCfg = 0x028;
constexpr uint32_t kRefStatus = 0x02C;
constexpr uint32_t kPidKp = 0x040;
constexpr uint32_t kPidKi = 0x044;
constexpr uint32_t kPidKd = 0x048;
constexpr uint32_t kPidIntLimit = 0x04C;
constexpr uint32_t kBoostCfg = 0x050;
constexpr uint32_t kRamp1Cfg = 0x054;
constexpr uint32_t kRamp2Cfg = 0x058;
constexpr uint32_t kRamp2Floor = 0x05C;
constexpr uint32_t kTsw = 0x060;
constexpr uint32_t kPulseCfg = 0x064;
constexpr uint32_t kPhaseEn = 0x068;
constexpr uint32_t kInsOffsetLo = 0x06C;
constexpr uint32_t kInsOffsetHi = 0x070;
constexpr uint32_t kTonStatus = 0x074;
constexpr uint32_t kOcPhaseCfg = 0x088;
constexpr uint32_t kIsnsCal0 = 0x0A0;
constexpr uint32_t kShareCfg = 0x0C0;
constexpr uint32_t kIlimCfg = 0x0C4;
constexpr uint32_t kCalCtrl = 0x100;
constexpr uint32_t kCalStatus = 0x104;
constexpr uint32_t kCalTarget = 0x110;
constexpr uint32_t kCalTable0 = 0x120;
constexpr uint32_t kCalCount0 = 0x150;
constexpr uint32_t kLogEntry = 0x188;
constexpr uint32_t kPhaseState = 0x1A0;
constexpr uint32_t kTelPhase0 = 0x1C0;
constexpr uint32_t kTelTotal = 0x1E0;
constexpr uint32_t kIdValue = 0x4D520101;
constexpr uint32_t kCommitBit = 1u << 1;
constexpr uint32_t kRailEnBit = 1u << 0;
constexpr uint32_t kCalStartBit = 1u << 16;
constexpr uint32_t kFaultClearBit = 1u << 2;
}  // namespace reg

const RegDef* find_register(uint32_t address);
const std::vector<RegDef>& register_table();
int group_index(RegGroup group);

// Shadows, live copies and pending commits
class RegisterFile {
 public:
  RegisterFile() { reset(); }

  void reset();

  // A completed write; returns the error the slave must raise
  bool write(uint32_t address, uint32_t data, uint32_t strobe);
  bool read_error(uint32_t address) const;

  // What a read must return where the model knows it exactly
  bool known_read(uint32_t address, uint32_t& value) const;

  uint32_t shadow(uint32_t address) const;
  uint32_t live(uint32_t address) const;

  bool pending(int group) const { return pending_[group]; }
  bool any_pending() const;
  void apply(int group);

  bool commit_written() const { return commit_written_; }
  void clear_commit_written() { commit_written_ = false; }

 private:
  std::array<uint32_t, 1024> shadow_{};
  std::array<uint32_t, 1024> live_{};
  std::array<bool, kGroupCount> pending_{};
  bool commit_written_ = false;
};

}  // namespace mrt
