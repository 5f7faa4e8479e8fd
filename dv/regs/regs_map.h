#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace regsbench {

enum class Access { kRO, kRW, kRC, kW1C, kW1P };

struct Register {
  std::string name;
  Access access = Access::kRO;
  uint32_t offset = 0;
  uint32_t count = 1;            // array entries, 4 bytes apart
  bool has_offset = false;
  bool has_reset = false;        // RO registers that show hardware state have none
  std::vector<uint32_t> resets;  // one a entry
  uint32_t mask = 0;             // union of the field masks
  std::map<std::string, uint32_t> fields;

  uint32_t address(uint32_t entry) const { return offset + 4 * entry; }
  uint32_t field(const std::string& field_name) const;
};

class RegisterMap {
 public:
  // Returns an empty string on success, else the first line that could not be read.
  std::string read(const std::string& path);

  const std::vector<Register>& registers() const { return registers_; }
  const Register& get(const std::string& name) const;
  // Register and entry at a word address, or nullptr where none is mapped.
  const Register* at(uint32_t address, uint32_t* entry) const;

 private:
  std::vector<Register> registers_;
};

const char* access_name(Access access);

}  // namespace regsbench
