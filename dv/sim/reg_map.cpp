// Register map for the bench

#include "reg_map.h"

#include <cctype>
#include <sstream>
#include <stdexcept>

namespace mrt::sim {

namespace {

// One row per register (or per array): name, offset, elements, access and
// fields as "NAME:MSB:LSB", with a trailing 's' for signed fields
struct Row {
  const char* name;
  uint32_t offset;
  int elements;
  Access access;
  const char* fields;
};

constexpr uint32_t kWordBytes = 4;

const Row kRows[] = {
    {"ID", 0x000, 1, Access::kRo, "MINOR:7:0 MAJOR:15:8 DESIGN:31:16"},
    {"CTRL", 0x004, 1, Access::kRw, "RAIL_EN:0:0 COMMIT:1:1 FAULT_CLEAR:2:2"},
    {"STATUS", 0x008, 1, Access::kRo,
     "RAIL_STATE:2:0 PGOOD:3:3 COMMIT_PENDING:4:4 BOOST:5:5 ALERT:6:6 CAL_DONE:7:7 HICCUP_COUNT:11:8 BOOST_ARMED:12:12"},
    {"IRQ_STATUS", 0x00C, 1, Access::kW1c,
     "FAULT:0:0 PGOOD_RISE:1:1 PGOOD_FALL:2:2 COMMIT_DONE:3:3 CAL_DONE:4:4 LOG_DROP:5:5"},
    {"IRQ_ENABLE", 0x010, 1, Access::kRw,
     "FAULT:0:0 PGOOD_RISE:1:1 PGOOD_FALL:2:2 COMMIT_DONE:3:3 CAL_DONE:4:4 LOG_DROP:5:5"},
    {"VBOOT", 0x020, 1, Access::kRw, "CODE:11:0"},
    {"VID_TARGET", 0x024, 1, Access::kRw, "CODE:11:0"},
    {"REF_CFG", 0x028, 1, Access::kRw, "SS_STEP:7:0 SLEW_STEP:15:8 TICK_DIV:24:16"},
    {"REF_STATUS", 0x02C, 1, Access::kRo, "CODE:11:0 RAMPING:16:16 SS_DONE:17:17"},
    {"PID_KP", 0x040, 1, Access::kRw, "KP:15:0"},
    {"PID_KI", 0x044, 1, Access::kRw, "KI:15:0"},
    {"PID_KD", 0x048, 1, Access::kRw, "KD:15:0"},
    {"PID_INT_LIMIT", 0x04C, 1, Access::kRw, "LIMIT:15:0"},
    {"BOOST_CFG", 0x050, 1, Access::kRw, "ON:8:0 SETTLE:15:9 OFF:24:16 EN:31:31"},
    {"RAMP1_CFG", 0x054, 1, Access::kRw, "GAIN:15:0 LEAK:19:16"},
    {"RAMP2_CFG", 0x058, 1, Access::kRw, "START:15:0s SLOPE:31:16"},
    {"RAMP2_FLOOR", 0x05C, 1, Access::kRw, "FLOOR:15:0s"},
    {"TSW", 0x060, 1, Access::kRw, "PERIOD:15:0"},
    {"PULSE_CFG", 0x064, 1, Access::kRw, "MIN_OFF:7:0 MIN_ON:24:16"},
    {"PHASE_EN", 0x068, 1, Access::kRw, "MASK:7:0"},
    {"INS_OFFSET_LO", 0x06C, 1, Access::kRw, "P0:4:0 P1:12:8 P2:20:16 P3:28:24"},
    {"INS_OFFSET_HI", 0x070, 1, Access::kRw, "P4:4:0 P5:12:8 P6:20:16 P7:28:24"},
    {"TON_STATUS", 0x074, 1, Access::kRo, "BASE_TON:12:0 VIN_AVG:27:16"},
    {"OV_CFG", 0x080, 1, Access::kRw, "THRESHOLD:8:0 COUNT:19:16 RESPONSE:25:24"},
    {"UV_CFG", 0x084, 1, Access::kRw, "THRESHOLD:8:0 COUNT:19:16 RESPONSE:25:24"},
    {"OC_PHASE_CFG", 0x088, 1, Access::kRw, "LIMIT:11:0 COUNT:19:16 RESPONSE:25:24"},
    {"OC_TOTAL_CFG", 0x08C, 1, Access::kRw, "LIMIT:15:0 COUNT:19:16 RESPONSE:25:24"},
    {"OT_CFG", 0x090, 1, Access::kRw, "LIMIT:11:0 HYSTERESIS:23:12 RESPONSE:25:24"},
    {"HICCUP_CFG", 0x094, 1, Access::kRw, "WAIT_US:15:0 MAX:19:16"},
    {"SHED_CFG", 0x098, 1, Access::kRw, "SHED_THRESHOLD:15:0 ADD_THRESHOLD:31:16"},
    {"SHED_DWELL", 0x09C, 1, Access::kRw, "DWELL_US:15:0 MIN_PHASES:19:16 EN:24:24"},
    {"ISNS_CAL", 0x0A0, 8, Access::kRw, "OFFSET:9:0 GAIN:27:16"},
    {"SHARE_CFG", 0x0C0, 1, Access::kRw, "GAIN:7:0 CLAMP:12:8 FILTER:19:16"},
    {"ILIM_CFG", 0x0C4, 1, Access::kRw, "LIMIT:11:0 EN:31:31"},
    {"CAL_CTRL", 0x100, 1, Access::kRw, "PHASES:8:0 START:16:16"},
    {"CAL_STATUS", 0x104, 1, Access::kRo, "BUSY:8:0 DONE:15:15 SKIPPED:24:16"},
    {"CAL_RESULT", 0x108, 1, Access::kRo, "PASSED:8:0 FAILED:24:16"},
    {"CAL_CFG", 0x10C, 1, Access::kRw, "STALL_LIMIT:7:0 GLITCH_TOL:11:8 TRACK_THRESHOLD:23:16 DRIFT_BOUND:29:24"},
    {"CAL_TARGET", 0x110, 1, Access::kRw, "TARGET:12:0 BRACKET_LIMIT:23:16"},
    {"CAL_LIMITS", 0x114, 1, Access::kRw, "MIN_COUNT:12:0 MAX_COUNT:28:16"},
    {"CAL_TABLE", 0x120, 9, Access::kRo, "CODE:5:0 CAUSE:11:8 RETRIES:13:12 PASSED:16:16 GAVE_UP:17:17"},
    {"CAL_COUNT", 0x150, 9, Access::kRo, "COUNT_K:12:0 COUNT_K1:28:16"},
    {"LOG_STATUS", 0x180, 1, Access::kRo, "LEVEL:4:0 DROPPED:15:8"},
    {"LOG_TIME", 0x184, 1, Access::kRo, "TIME_US:31:0"},
    {"LOG_ENTRY", 0x188, 1, Access::kRo,
     "SOURCE:1:0 INDEX:7:4 CAUSE:11:8 ACTION:14:12 REPEATS:23:16 VALID:31:31"},
    {"LOG_POP", 0x18C, 1, Access::kWo, "POP:0:0"},
    {"PHASE_STATE", 0x1A0, 1, Access::kRo, "ACTIVE:7:0 FINE:15:8 READY:23:16 CALIBRATING:31:24"},
    {"TEL_PHASE", 0x1C0, 8, Access::kRo, "CURRENT:11:0s PEAK:27:16s"},
    {"TEL_TOTAL", 0x1E0, 1, Access::kRo, "CURRENT:15:0s PEAK:31:16s"},
    {"TEL_VIN", 0x1E4, 1, Access::kRo, "VIN:11:0"},
    {"TEL_TEMP", 0x1E8, 1, Access::kRo, "TEMP:11:0s PEAK:27:16s"},
    {"TEL_PEAK_CLR", 0x1EC, 1, Access::kWo, "CLEAR:0:0"},
};

std::vector<FieldInfo> parse_fields(const std::string& text) {
  std::vector<FieldInfo> fields;
  std::stringstream stream(text);
  std::string item;
  while (stream >> item) {
    FieldInfo field;
    const auto first = item.find(':');
    const auto second = item.find(':', first + 1);
    field.name = item.substr(0, first);
    std::string low = item.substr(second + 1);
    if (!low.empty() && low.back() == 's') {
      field.is_signed = true;
      low.pop_back();
    }
    const int msb = std::stoi(item.substr(first + 1, second - first - 1));
    field.lsb = std::stoi(low);
    field.width = msb - field.lsb + 1;
    fields.push_back(field);
  }
  return fields;
}

}  // namespace

std::string upper(const std::string& text) {
  std::string result = text;
  for (auto& character : result) character = static_cast<char>(std::toupper(static_cast<unsigned char>(character)));
  return result;
}

int64_t FieldInfo::extract_signed(uint32_t word) const {
  const uint32_t raw = extract(word);
  if (!is_signed || width >= 32) return raw;
  const uint32_t sign = 1u << (width - 1);
  return static_cast<int64_t>(raw ^ sign) - static_cast<int64_t>(sign);
}

RegisterMap::RegisterMap() {
  for (const auto& row : kRows) {
    const auto fields = parse_fields(row.fields);
    for (int element = 0; element < row.elements; ++element) {
      RegisterInfo reg;
      reg.name = row.elements > 1 ? std::string(row.name) + "[" + std::to_string(element) + "]" : row.name;
      reg.address = row.offset + kWordBytes * static_cast<uint32_t>(element);
      reg.access = row.access;
      reg.fields = fields;
      registers_.push_back(reg);
    }
  }
}

const RegisterMap& RegisterMap::instance() {
  static const RegisterMap map;
  return map;
}

const RegisterInfo* RegisterMap::find(const std::string& name) const {
  const std::string wanted = upper(name);
  for (const auto& reg : registers_) {
    if (reg.name == wanted) return &reg;
  }
  return nullptr;
}

const RegisterInfo* RegisterMap::find(uint32_t address) const {
  for (const auto& reg : registers_) {
    if (reg.address == address) return &reg;
  }
  return nullptr;
}

const RegisterInfo& RegisterMap::at(const std::string& name) const {
  const RegisterInfo* reg = find(name);
  if (reg == nullptr) throw std::runtime_error("no register " + name);
  return *reg;
}

const FieldInfo* RegisterMap::field(const RegisterInfo& reg, const std::string& name) const {
  const std::string wanted = upper(name);
  for (const auto& candidate : reg.fields) {
    if (candidate.name == wanted) return &candidate;
  }
  return nullptr;
}

std::string RegisterMap::describe(const RegisterInfo& reg, uint32_t word) const {
  std::ostringstream text;
  bool first = true;
  for (const auto& field : reg.fields) {
    if (!first) text << ' ';
    first = false;
    text << field.name << '=';
    if (field.is_signed) {
      text << field.extract_signed(word);
    } else if (field.width > 8) {
      text << field.extract(word);
    } else {
      text << "0x" << std::hex << field.extract(word) << std::dec;
    }
  }
  return text.str();
}

}  // namespace mrt::sim
