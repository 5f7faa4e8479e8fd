#include "regs_map.h"

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <regex>

namespace regsbench {

const char* access_name(Access access) {
  switch (access) {
    case Access::kRO:
      return "RO";
    case Access::kRW:
      return "RW";
    case Access::kRC:
      return "RC";
    case Access::kW1C:
      return "W1C";
    case Access::kW1P:
      return "W1P";
  }
  return "?";
}

uint32_t Register::field(const std::string& field_name) const {
  auto found = fields.find(field_name);
  if (found == fields.end()) {
    std::fprintf(stderr, "register %s has no field %s in the header\n", name.c_str(), field_name.c_str());
    std::exit(2);
  }
  return found->second;
}

namespace {

bool parse_access(const std::string& text, Access* access) {
  static const std::map<std::string, Access> names = {
      {"RO", Access::kRO}, {"RW", Access::kRW}, {"RC", Access::kRC}, {"W1C", Access::kW1C}, {"W1P", Access::kW1P}};
  auto found = names.find(text);
  if (found == names.end()) return false;
  *access = found->second;
  return true;
}

bool parse_number(const std::string& text, uint32_t* value) {
  static const std::regex number(R"((0x[0-9A-Fa-f]+|[0-9]+)u)");
  std::smatch match;
  if (!std::regex_match(text, match, number)) return false;
  *value = static_cast<uint32_t>(std::stoul(match[1].str(), nullptr, 0));
  return true;
}

}  // namespace

std::string RegisterMap::read(const std::string& path) {
  std::ifstream file(path);
  if (!file) return "cannot open " + path;

  static const std::regex heading(R"(^/\* ([A-Z0-9_]+): .* \((RO|RW|RC|W1C|W1P)\) \*/$)");
  static const std::regex comment(R"(^/\*.*\*/$)");
  static const std::regex guard(R"(^(#ifndef GDF_REGS_H|#define GDF_REGS_H|#endif)$)");
  static const std::regex define(R"(^#define GDF_([A-Z0-9_]+)(\(n\))? (.+)$)");
  static const std::regex array_offset(R"(^\((0x[0-9A-Fa-f]+)u \+ 4u \* \(n\)\)$)");

  registers_.clear();
  Register* current = nullptr;
  std::string line;
  int number = 0;
  while (std::getline(file, line)) {
    ++number;
    const std::string where = path + ":" + std::to_string(number) + ": ";
    std::smatch match;
    if (line.empty() || std::regex_match(line, guard)) continue;
    if (std::regex_match(line, match, heading)) {
      registers_.emplace_back();
      current = &registers_.back();
      current->name = match[1].str();
      parse_access(match[2].str(), &current->access);
      continue;
    }
    if (std::regex_match(line, comment)) {
      current = nullptr;
      continue;
    }
    if (!std::regex_match(line, match, define)) return where + "unread line: " + line;
    if (!current) continue;  // index and word-order constants after the register blocks

    const std::string macro = match[1].str();
    const bool indexed = match[2].matched;
    const std::string value = match[3].str();
    const std::string prefix = current->name + "_";
    if (macro.compare(0, prefix.size(), prefix) != 0) return where + "macro outside its register: " + line;
    const std::string rest = macro.substr(prefix.size());
    uint32_t word = 0;

    if (rest == "OFFSET" && indexed) {
      std::smatch base;
      if (!std::regex_match(value, base, array_offset)) return where + "unread array offset: " + line;
      current->offset = static_cast<uint32_t>(std::stoul(base[1].str(), nullptr, 16));
      current->has_offset = true;
    } else if (indexed) {
      return where + "unread indexed macro: " + line;
    } else if (!parse_number(value, &word)) {
      return where + "unread value: " + line;
    } else if (rest == "OFFSET") {
      current->offset = word;
      current->has_offset = true;
    } else if (rest == "COUNT") {
      current->count = word;
    } else if (rest == "RESET") {
      current->has_reset = true;
      current->resets.assign(1, word);
    } else if (rest.compare(0, 6, "RESET_") == 0) {
      const size_t entry = std::stoul(rest.substr(6));
      current->has_reset = true;
      if (current->resets.size() <= entry) current->resets.resize(entry + 1, 0);
      current->resets[entry] = word;
    } else if (rest.size() > 5 && rest.compare(rest.size() - 5, 5, "_MASK") == 0) {
      current->fields[rest.substr(0, rest.size() - 5)] = word;
      current->mask |= word;
    } else if (rest.size() > 6 && rest.compare(rest.size() - 6, 6, "_SHIFT") == 0) {
      // shifts follow from the masks
    } else {
      return where + "unknown macro: " + line;
    }
  }

  // CONSISTENCY
  if (registers_.empty()) return path + ": no register found";
  for (Register& reg : registers_) {
    if (!reg.has_offset) return reg.name + ": no offset";
    if (reg.fields.empty()) return reg.name + ": no field";
    if (reg.count == 0) return reg.name + ": zero entries";
    if (reg.has_reset && reg.resets.size() == 1 && reg.count > 1) reg.resets.assign(reg.count, reg.resets[0]);
    if (reg.has_reset && reg.resets.size() != reg.count) return reg.name + ": reset values and entries differ";
    for (uint32_t reset : reg.resets)
      if (reset & ~reg.mask) return reg.name + ": reset value outside its fields";
    if (reg.offset & 3) return reg.name + ": offset not word aligned";
  }
  for (size_t i = 0; i < registers_.size(); ++i)
    for (size_t j = i + 1; j < registers_.size(); ++j) {
      const Register& a = registers_[i];
      const Register& b = registers_[j];
      if (a.offset < b.address(b.count) && b.offset < a.address(a.count)) return a.name + " overlaps " + b.name;
    }
  return "";
}

const Register& RegisterMap::get(const std::string& name) const {
  for (const Register& reg : registers_)
    if (reg.name == name) return reg;
  std::fprintf(stderr, "register %s is not in the header\n", name.c_str());
  std::exit(2);
}

const Register* RegisterMap::at(uint32_t address, uint32_t* entry) const {
  for (const Register& reg : registers_) {
    if (address >= reg.offset && address < reg.address(reg.count)) {
      *entry = (address - reg.offset) / 4;
      return &reg;
    }
  }
  return nullptr;
}

}  // namespace regsbench
