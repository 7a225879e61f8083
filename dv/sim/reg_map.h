// Register map for the bench
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace mrt::sim {

enum class Access { kRw, kRo, kW1c, kWo };

struct FieldInfo {
  std::string name;
  int lsb = 0;
  int width = 1;
  bool is_signed = false;

  uint32_t mask() const { return (width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1u)) << lsb; }
  uint32_t extract(uint32_t word) const { return (word & mask()) >> lsb; }
  int64_t extract_signed(uint32_t word) const;
  uint32_t insert(uint32_t word, uint32_t value) const { return (word & ~mask()) | ((value << lsb) & mask()); }
};

struct RegisterInfo {
  std::string name;
  uint32_t address = 0;
  Access access = Access::kRw;
  std::vector<FieldInfo> fields;
};

class RegisterMap {
 public:
  static const RegisterMap& instance();

  // Name lookup ignores case; "CAL_TABLE[3]" names an element
  const RegisterInfo* find(const std::string& name) const;
  const RegisterInfo* find(uint32_t address) const;
  const FieldInfo* field(const RegisterInfo& reg, const std::string& name) const;
  const RegisterInfo& at(const std::string& name) const;
  const std::vector<RegisterInfo>& registers() const { return registers_; }

  // "RAIL_STATE=3 PGOOD=1 ..."
  std::string describe(const RegisterInfo& reg, uint32_t word) const;

 private:
  RegisterMap();
  std::vector<RegisterInfo> registers_;
};

std::string upper(const std::string& text);

}  // namespace mrt::sim
