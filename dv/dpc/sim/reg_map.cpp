// Register map, from the field table of the register header

#include "reg_map.h"

#include <cstdlib>
#include <sstream>
#include <stdexcept>

namespace dpc::sim {

namespace {

// The build turns the register header's field table into this string
const char* const kFieldTable =
#include "dpc_regs_table.inc"
    ;

uint32_t parse_number(const std::string& text) {
  char* end = nullptr;
  const unsigned long value = std::strtoul(text.c_str(), &end, 0);
  if (text.empty() || *end != '\0') throw std::runtime_error("register table: bad number '" + text + "'");
  return static_cast<uint32_t>(value);
}

std::vector<std::string> split(const std::string& line) {
  std::vector<std::string> cells;
  std::stringstream stream(line);
  std::string cell;
  while (std::getline(stream, cell, ',')) cells.push_back(cell);
  if (!line.empty() && line.back() == ',') cells.push_back("");
  return cells;
}

}  // namespace

const FieldInfo* RegisterInfo::field(const std::string& wanted) const {
  for (const auto& candidate : fields) {
    if (candidate.name == wanted) return &candidate;
  }
  return nullptr;
}

bool RegisterInfo::read_only() const {
  for (const auto& candidate : fields) {
    if (candidate.access != "RO") return false;
  }
  return true;
}

bool RegisterInfo::write_only() const {
  for (const auto& candidate : fields) {
    if (candidate.access != "W1") return false;
  }
  return true;
}

uint32_t RegisterInfo::reset_value() const {
  uint32_t value = 0;
  for (const auto& candidate : fields) value = candidate.put(value, candidate.reset);
  return value;
}

RegisterMap::RegisterMap() {
  std::stringstream table(kFieldTable);
  std::string line;
  bool header = true;
  while (std::getline(table, line)) {
    if (!line.empty() && line.back() == '\r') line.pop_back();
    if (line.empty()) continue;
    if (header) {
      header = false;
      continue;
    }
    const auto cells = split(line);
    if (cells.size() < 9) throw std::runtime_error("register table: short line '" + line + "'");
    RegisterInfo* reg = nullptr;
    for (auto& known : registers_) {
      if (known.name == cells[0]) reg = &known;
    }
    if (reg == nullptr) {
      registers_.emplace_back();
      reg = &registers_.back();
      reg->name = cells[0];
      reg->offset = parse_number(cells[1]);
      reg->count = static_cast<int>(parse_number(cells[2]));
      reg->stride = parse_number(cells[3]);
    }
    FieldInfo field;
    field.name = cells[4];
    field.msb = static_cast<int>(parse_number(cells[5]));
    field.lsb = static_cast<int>(parse_number(cells[6]));
    field.access = cells[7];
    field.reset = parse_number(cells[8]);
    field.is_signed = cells.size() > 9 && cells[9] == "s";
    reg->fields.push_back(field);
  }
  if (registers_.empty()) throw std::runtime_error("register table is empty");
}

const RegisterMap& RegisterMap::instance() {
  static const RegisterMap map;
  return map;
}

const RegisterInfo* RegisterMap::find(const std::string& name) const {
  for (const auto& reg : registers_) {
    if (reg.name == name) return &reg;
  }
  return nullptr;
}

bool RegisterMap::resolve(const std::string& token, RegisterRef& ref) const {
  ref = RegisterRef();
  ref.text = token;
  if (!token.empty() && token[0] == '@') {
    char* end = nullptr;
    const unsigned long value = std::strtoul(token.c_str() + 1, &end, 0);
    if (token.size() < 2 || *end != '\0') return false;
    ref.address = static_cast<uint32_t>(value);
    for (const auto& reg : registers_) {
      for (int index = 0; index < reg.count; ++index) {
        if (reg.address(index) == ref.address) {
          ref.info = &reg;
          ref.index = index;
        }
      }
    }
    return true;
  }
  std::string name = token;
  int index = 0;
  const auto bracket = token.find('[');
  if (bracket != std::string::npos) {
    if (token.back() != ']') return false;
    name = token.substr(0, bracket);
    char* end = nullptr;
    const std::string digits = token.substr(bracket + 1, token.size() - bracket - 2);
    index = static_cast<int>(std::strtol(digits.c_str(), &end, 0));
    if (digits.empty() || *end != '\0') return false;
  }
  ref.info = find(name);
  if (ref.info == nullptr || index < 0 || index >= ref.info->count) return false;
  ref.index = index;
  ref.address = ref.info->address(index);
  return true;
}

uint32_t RegisterMap::address(const std::string& name, int index) const {
  const RegisterInfo* reg = find(name);
  if (reg == nullptr || index < 0 || index >= reg->count) {
    throw std::runtime_error("no register " + name + "[" + std::to_string(index) + "]");
  }
  return reg->address(index);
}

bool RegisterMap::mapped(uint32_t address, int domains) const {
  if (address & 3u) return false;
  for (const auto& reg : registers_) {
    for (int index = 0; index < reg.count; ++index) {
      if (reg.address(index) != address) continue;
      return reg.count == 1 || index < domains;
    }
  }
  return false;
}

}  // namespace dpc::sim
