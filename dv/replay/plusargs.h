// Plusarg reader shared by the replay and the model link.
#pragma once

#include <cstring>
#include <string>

namespace replay {

// True when arg is +name=value, with the value returned.
inline bool plusarg(const char* arg, const char* name, std::string& value) {
  const size_t length = std::strlen(name);
  if (arg[0] != '+' || std::strncmp(arg + 1, name, length) != 0 || arg[1 + length] != '=') return false;
  value = arg + 2 + length;
  return true;
}

}  // namespace replay
