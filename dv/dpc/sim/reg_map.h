// Register map, from the field table of the register header
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace dpc::sim {

struct FieldInfo {
  std::string name;
  int msb = 0;
  int lsb = 0;
  std::string access;
  uint32_t reset = 0;
  bool is_signed = false;

  uint32_t mask() const { return (msb - lsb == 31 ? 0xFFFFFFFFu : ((1u << (msb - lsb + 1)) - 1u)) << lsb; }
  uint32_t get(uint32_t word) const { return (word & mask()) >> lsb; }
  uint32_t put(uint32_t word, uint32_t value) const { return (word & ~mask()) | ((value << lsb) & mask()); }
};

struct RegisterInfo {
  std::string name;
  uint32_t offset = 0;
  int count = 1;
  uint32_t stride = 4;
  std::vector<FieldInfo> fields;

  uint32_t address(int index) const { return offset + stride * static_cast<uint32_t>(index); }
  const FieldInfo* field(const std::string& name) const;
  bool read_only() const;
  bool write_only() const;
  uint32_t reset_value() const;
};

// A register reference as scripts write it: NAME, NAME[i] or @ADDRESS
struct RegisterRef {
  const RegisterInfo* info = nullptr;
  int index = 0;
  uint32_t address = 0;
  std::string text;
};

class RegisterMap {
 public:
  static const RegisterMap& instance();

  const RegisterInfo* find(const std::string& name) const;
  bool resolve(const std::string& token, RegisterRef& ref) const;
  uint32_t address(const std::string& name, int index = 0) const;
  const std::vector<RegisterInfo>& registers() const { return registers_; }

  // Every mapped word address of a build with this many domains
  bool mapped(uint32_t address, int domains) const;

 private:
  RegisterMap();
  std::vector<RegisterInfo> registers_;
};

}  // namespace dpc::sim
