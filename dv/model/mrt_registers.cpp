// Register file as the model sees it

#include "mrt_registers.h"

namespace mrt {

namespace {

constexpr uint32_t kWordMask = 0xFFFFFFFFu;

std::vector<RegDef> build_table() {
  using A = RegAccess;
  using G = RegGroup;
  std::vector<RegDef> table = {
      {"ID", 0x000, A::kReadOnly, 0, reg::kIdValue, G::kNone},
      {"CTRL", 0x004, A::kReadWrite, 0x1, 0, G::kDirect},
      {"STATUS", 0x008, A::kReadOnly, 0, 0, G::kNone},
      {"IRQ_STATUS", 0x00C, A::kWriteOneClear, 0, 0, G::kNone},
      {"IRQ_ENABLE", 0x010, A::kReadWrite, 0x3F, 0, G::kDirect},
      {"VBOOT", 0x020, A::kReadWrite, 0xFFF, 1600, G::kDirect},
      {"VID_TARGET", 0x024, A::kReadWrite, 0xFFF, 1600, G::kDirect},
      {"REF_CFG", 0x028, A::kReadWrite, 0x01FFFFFF, 10u | (20u << 8) | (399u << 16), G::kDirect},
      {"REF_STATUS", 0x02C, A::kReadOnly, 0, 0, G::kNone},
      {"PID_KP", 0x040, A::kReadWrite, 0xFFFF, 1024, G::kLoop},
      {"PID_KI", 0x044, A::kReadWrite, 0xFFFF, 4, G::kLoop},
      {"PID_KD", 0x048, A::kReadWrite, 0xFFFF, 0, G::kLoop},
      {"PID_INT_LIMIT", 0x04C, A::kReadWrite, 0xFFFF, 4096, G::kLoop},
      {"BOOST_CFG", 0x050, A::kReadWrite, 0x81FFFFFF, 100u | (60u << 16) | (1u << 31), G::kLoop},
      {"RAMP1_CFG", 0x054, A::kReadWrite, 0x000FFFFF, 21u | (10u << 16), G::kLoop},
      {"RAMP2_CFG", 0x058, A::kReadWrite, kWordMask, 40u | (128u << 16), G::kLoop},
      {"RAMP2_FLOOR", 0x05C, A::kReadWrite, 0xFFFF, 0xFFD8, G::kLoop},
      {"TSW", 0x060, A::kReadWrite, 0xFFFF, 21333, G::kTiming},
      {"PULSE_CFG", 0x064, A::kReadWrite, 0x01FF00FF, 20u | (8u << 16), G::kTiming},
      {"PHASE_EN", 0x068, A::kReadWrite, 0xFF, 0xFF, G::kTiming},
      {"INS_OFFSET_LO", 0x06C, A::kReadWrite, 0x1F1F1F1F, 0, G::kTiming},
      {"INS_OFFSET_HI", 0x070, A::kReadWrite, 0x1F1F1F1F, 0, G::kTiming},
      {"TON_STATUS", 0x074, A::kReadOnly, 0, 0, G::kNone},
      {"OV_CFG", 0x080, A::kReadWrite, 0x030F01FF, 200u | (4u << 16), G::kLimits},
      {"UV_CFG", 0x084, A::kReadWrite, 0x030F01FF, 200u | (4u << 16) | (2u << 24), G::kLimits},
      {"OC_PHASE_CFG", 0x088, A::kReadWrite, 0x030F0FFF, 400u | (8u << 16) | (2u << 24), G::kLimits},
      {"OC_TOTAL_CFG", 0x08C, A::kReadWrite, 0x030FFFFF, 3000u | (8u << 16) | (2u << 24), G::kLimits},
      {"OT_CFG", 0x090, A::kReadWrite, 0x03FFFFFF, 960u | (80u << 12) | (1u << 24), G::kLimits},
      {"HICCUP_CFG", 0x094, A::kReadWrite, 0x000FFFFF, 200u | (3u << 16), G::kLimits},
      {"SHED_CFG", 0x098, A::kReadWrite, kWordMask, 50u | (100u << 16), G::kLimits},
      {"SHED_DWELL", 0x09C, A::kReadWrite, 0x010FFFFF, 50u | (2u << 16), G::kLimits},
      {"SHARE_CFG", 0x0C0, A::kReadWrite, 0x000F1FFF, 16u | (8u << 8) | (6u << 16), G::kCurrentSense},
      {"ILIM_CFG", 0x0C4, A::kReadWrite, 0x80000FFF, 250u, G::kLimits},
      {"CAL_CTRL", 0x100, A::kReadWrite, 0x1FF, 0, G::kDirect},
      {"CAL_STATUS", 0x104, A::kReadOnly, 0, 0, G::kNone},
      {"CAL_RESULT", 0x108, A::kReadOnly, 0, 0, G::kNone},
      {"CAL_CFG", 0x10C, A::kReadWrite, 0x3FFF0FFF, 64u | (4u << 8) | (16u << 16) | (8u << 24), G::kDirect},
      {"CAL_TARGET", 0x110, A::kReadWrite, 0x00FF1FFF, 2048u | (24u << 16), G::kDirect},
      {"CAL_LIMITS", 0x114, A::kReadWrite, 0x1FFF1FFF, 1024u | (4096u << 16), G::kDirect},
      {"LOG_STATUS", 0x180, A::kReadOnly, 0, 0, G::kNone},
      {"LOG_TIME", 0x184, A::kReadOnly, 0, 0, G::kNone},
      {"LOG_ENTRY", 0x188, A::kReadOnly, 0, 0, G::kNone},
      {"LOG_POP", 0x18C, A::kWriteOnly, 0, 0, G::kDirect},
      {"PHASE_STATE", 0x1A0, A::kReadOnly, 0, 0, G::kNone},
      {"TEL_TOTAL", 0x1E0, A::kReadOnly, 0, 0, G::kNone},
      {"TEL_VIN", 0x1E4, A::kReadOnly, 0, 0, G::kNone},
      {"TEL_TEMP", 0x1E8, A::kReadOnly, 0, 0, G::kNone},
      {"TEL_PEAK_CLR", 0x1EC, A::kWriteOnly, 0, 0, G::kDirect},
  };

  // Arrays
  static const char* const kIsnsNames[] = {"ISNS_CAL[0]", "ISNS_CAL[1]", "ISNS_CAL[2]", "ISNS_CAL[3]",
                                           "ISNS_CAL[4]", "ISNS_CAL[5]", "ISNS_CAL[6]", "ISNS_CAL[7]"};
  static const char* const kTelNames[] = {"TEL_PHASE[0]", "TEL_PHASE[1]", "TEL_PHASE[2]", "TEL_PHASE[3]",
                                          "TEL_PHASE[4]", "TEL_PHASE[5]", "TEL_PHASE[6]", "TEL_PHASE[7]"};
  static const char* const kTableNames[] = {"CAL_TABLE[0]", "CAL_TABLE[1]", "CAL_TABLE[2]",
                                            "CAL_TABLE[3]", "CAL_TABLE[4]", "CAL_TABLE[5]",
                                            "CAL_TABLE[6]", "CAL_TABLE[7]", "CAL_TABLE[8]"};
  static const char* const kCountNames[] = {"CAL_COUNT[0]", "CAL_COUNT[1]", "CAL_COUNT[2]",
                                            "CAL_COUNT[3]", "CAL_COUNT[4]", "CAL_COUNT[5]",
                                            "CAL_COUNT[6]", "CAL_COUNT[7]", "CAL_COUNT[8]"};
  for (uint32_t index = 0; index < 8; ++index) {
    table.push_back({kIsnsNames[index], 0x0A0 + 4 * index, A::kReadWrite, 0x0FFF03FF, 128u | (2048u << 16),
                     G::kCurrentSense});
    table.push_back({kTelNames[index], 0x1C0 + 4 * index, A::kReadOnly, 0, 0, G::kNone});
  }
  for (uint32_t index = 0; index < 9; ++index) {
    table.push_back({kTableNames[index], reg::kCalTable0 + 4 * index, A::kReadOnly, 0, 32, G::kNone});
    table.push_back({kCountNames[index], reg::kCalCount0 + 4 * index, A::kReadOnly, 0, 0, G::kNone});
  }
  return table;
}

uint32_t strobe_mask(uint32_t strobe) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; ++lane) {
    if ((strobe >> lane) & 1u) mask |= 0xFFu << (8 * lane);
  }
  return mask;
}

}  // namespace

const std::vector<RegDef>& register_table() {
  static const std::vector<RegDef> table = build_table();
  return table;
}

const RegDef* find_register(uint32_t address) {
  for (const auto& def : register_table()) {
    if (def.address == address) return &def;
  }
  return nullptr;
}

int group_index(RegGroup group) {
  switch (group) {
    case RegGroup::kLoop:
      return 0;
    case RegGroup::kTiming:
      return 1;
    case RegGroup::kCurrentSense:
      return 2;
    case RegGroup::kLimits:
      return 3;
    default:
      return -1;
  }
}

void RegisterFile::reset() {
  shadow_.fill(0);
  live_.fill(0);
  for (const auto& def : register_table()) {
    shadow_[def.address / 4] = def.reset;
    live_[def.address / 4] = def.reset;
  }
  pending_.fill(false);
  commit_written_ = false;
}

bool RegisterFile::read_error(uint32_t address) const {
  return (address & 3u) != 0 || find_register(address) == nullptr;
}

bool RegisterFile::write(uint32_t address, uint32_t data, uint32_t strobe) {
  const RegDef* def = (address & 3u) == 0 ? find_register(address) : nullptr;
  if (def == nullptr || def->access == RegAccess::kReadOnly) return true;
  const uint32_t lanes = strobe_mask(strobe);

  // Commands act only on an enabled lane
  if (address == reg::kCtrl && (data & lanes & reg::kCommitBit)) {
    pending_.fill(true);
    commit_written_ = true;
  }
  if (def->access != RegAccess::kReadWrite) return false;
  uint32_t& word = shadow_[address / 4];
  const uint32_t keep = def->stored_mask & lanes;
  word = (word & ~keep) | (data & keep);
  if (group_index(def->group) < 0) live_[address / 4] = word;
  return false;
}

bool RegisterFile::known_read(uint32_t address, uint32_t& value) const {
  const RegDef* def = find_register(address);
  if (def == nullptr || (address & 3u) != 0) return false;
  if (address == reg::kId) {
    value = reg::kIdValue;
    return true;
  }
  if (def->access == RegAccess::kWriteOnly) {
    value = 0;
    return true;
  }
  if (def->access != RegAccess::kReadWrite) return false;
  value = shadow_[address / 4];
  return true;
}

uint32_t RegisterFile::shadow(uint32_t address) const { return shadow_[address / 4]; }
uint32_t RegisterFile::live(uint32_t address) const { return live_[address / 4]; }

bool RegisterFile::any_pending() const {
  for (bool flag : pending_) {
    if (flag) return true;
  }
  return false;
}

void RegisterFile::apply(int group) {
  for (const auto& def : register_table()) {
    if (group_index(def.group) == group) live_[def.address / 4] = shadow_[def.address / 4];
  }
  pending_[group] = false;
}

}  // namespace mrt
