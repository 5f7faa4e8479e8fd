// Packed layouts of the package's structs, read from the package text.
#include "gdf_tlm_pkg.h"

#include <cctype>
#include <fstream>
#include <regex>
#include <sstream>

namespace gdf_tlm {

// BITS
void Bits::put(int offset, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = offset + i;
    uint32_t mask = 1u << (bit % 32);
    bool one = i < 64 && ((value >> i) & 1u);
    if (one) {
      words_[bit / 32] |= mask;
    } else {
      words_[bit / 32] &= ~mask;
    }
  }
}

uint64_t Bits::get(int offset, int width) const {
  uint64_t value = 0;
  for (int i = 0; i < width && i < 64; ++i) {
    int bit = offset + i;
    if ((words_[bit / 32] >> (bit % 32)) & 1u) value |= uint64_t{1} << i;
  }
  return value;
}

// EXPRESSIONS
namespace {

class Expression {
 public:
  Expression(const std::string& text, const std::map<std::string, int64_t>& names)
      : text_(text), names_(names) {}

  int64_t value() {
    int64_t result = sum();
    skip();
    if (at_ < text_.size()) fail();
    return result;
  }

 private:
  void skip() {
    while (at_ < text_.size() && std::isspace(static_cast<unsigned char>(text_[at_]))) ++at_;
  }
  [[noreturn]] void fail() const { throw std::runtime_error("cannot evaluate '" + text_ + "'"); }

  int64_t sum() {
    int64_t result = product();
    for (;;) {
      skip();
      if (at_ < text_.size() && (text_[at_] == '+' || text_[at_] == '-')) {
        char op = text_[at_++];
        int64_t right = product();
        result = op == '+' ? result + right : result - right;
      } else {
        return result;
      }
    }
  }

  int64_t product() {
    int64_t result = unary();
    for (;;) {
      skip();
      if (at_ < text_.size() && (text_[at_] == '*' || text_[at_] == '/')) {
        char op = text_[at_++];
        int64_t right = unary();
        if (op == '/' && right == 0) fail();
        result = op == '*' ? result * right : result / right;
      } else {
        return result;
      }
    }
  }

  int64_t unary() {
    skip();
    if (at_ >= text_.size()) fail();
    char c = text_[at_];
    if (c == '-') {
      ++at_;
      return -unary();
    }
    if (c == '(') {
      ++at_;
      int64_t result = sum();
      skip();
      if (at_ >= text_.size() || text_[at_] != ')') fail();
      ++at_;
      return result;
    }
    if (std::isdigit(static_cast<unsigned char>(c))) {
      size_t end = at_;
      while (end < text_.size() && std::isdigit(static_cast<unsigned char>(text_[end]))) ++end;
      int64_t result = std::stoll(text_.substr(at_, end - at_));
      at_ = end;
      if (at_ < text_.size() && text_[at_] == '\'') return sized(result);
      return result;
    }
    if (std::isalpha(static_cast<unsigned char>(c)) || c == '_') {
      size_t end = at_;
      while (end < text_.size() &&
             (std::isalnum(static_cast<unsigned char>(text_[end])) || text_[end] == '_'))
        ++end;
      auto found = names_.find(text_.substr(at_, end - at_));
      if (found == names_.end()) fail();
      at_ = end;
      return found->second;
    }
    fail();
  }

  // Sized literal such as 23'b101_0000 or 32'h2069_9FB5, at the quote after its size.
  int64_t sized(int64_t size) {
    ++at_;
    if (at_ < text_.size() && (text_[at_] == 's' || text_[at_] == 'S')) ++at_;
    if (at_ >= text_.size() || size < 1 || size > 63) fail();
    int radix = 0;
    switch (std::tolower(static_cast<unsigned char>(text_[at_]))) {
      case 'b':
        radix = 2;
        break;
      case 'o':
        radix = 8;
        break;
      case 'd':
        radix = 10;
        break;
      case 'h':
        radix = 16;
        break;
      default:
        fail();
    }
    ++at_;
    uint64_t result = 0;
    int digits = 0;
    for (; at_ < text_.size(); ++at_) {
      char d = static_cast<char>(std::tolower(static_cast<unsigned char>(text_[at_])));
      if (d == '_') continue;
      int value = std::isdigit(static_cast<unsigned char>(d)) ? d - '0' : (d >= 'a' && d <= 'f') ? d - 'a' + 10 : 99;
      if (value >= radix) break;
      result = result * static_cast<uint64_t>(radix) + static_cast<uint64_t>(value);
      ++digits;
    }
    if (digits == 0 || (result >> size) != 0) fail();
    return static_cast<int64_t>(result);
  }

  std::string text_;
  const std::map<std::string, int64_t>& names_;
  size_t at_ = 0;
};

std::string strip_comments(const std::string& text) {
  std::string out;
  for (size_t i = 0; i < text.size(); ++i) {
    if (text.compare(i, 2, "//") == 0) {
      while (i < text.size() && text[i] != '\n') ++i;
      out += '\n';
    } else if (text.compare(i, 2, "/*") == 0) {
      size_t end = text.find("*/", i + 2);
      if (end == std::string::npos) throw std::runtime_error("unterminated comment");
      i = end + 1;
    } else {
      out += text[i];
    }
  }
  return out;
}

}  // namespace

// PACKAGE
Package::Package(const std::string& file_name) {
  std::ifstream file(file_name);
  if (!file) throw std::runtime_error("cannot open package " + file_name);
  std::stringstream buffer;
  buffer << file.rdbuf();
  parse(strip_comments(buffer.str()));
}

int64_t Package::eval(const std::string& expression) const {
  return Expression(expression, constants_).value();
}

int Package::type_width(const std::string& declaration, std::string& base) const {
  static const std::regex member(R"(^\s*(\w+)\s*(signed\s*)?(\[([^\]:]+):([^\]]+)\])?\s*$)");
  std::smatch match;
  if (!std::regex_match(declaration, match, member))
    throw std::runtime_error("cannot read type '" + declaration + "'");
  base = match[1];
  int unit = 1;
  if (base != "logic") unit = width(base);
  if (match[3].matched) {
    int64_t high = eval(match[4]);
    int64_t low = eval(match[5]);
    return unit * static_cast<int>((high > low ? high - low : low - high) + 1);
  }
  return unit;
}

void Package::parse(const std::string& text) {
  static const std::regex param(R"(localparam\s+int\s+(\w+)\s*=\s*([^;]+);)");
  static const std::regex typed(
      R"(localparam\s+logic\s+(signed\s+)?\[([^\]:]+):([^\]]+)\]\s*(\w+)\s*=\s*([^;]+);)");
  static const std::regex item(
      R"(typedef\s+(enum\s+logic\s*\[([^\]:]+):([^\]]+)\]\s*\{[^}]*\}|logic\s+(signed\s+)?\[([^\]:]+):([^\]]+)\]|struct\s+packed\s*\{([^}]*)\})\s*(\w+)\s*;)");

  // Parameters and types are read in text order, so each may use the ones above it.
  static const std::regex any(
      R"(localparam\s+int\s+\w+\s*=[^;]+;|localparam\s+logic\s+(signed\s+)?\[[^\]]+\]\s*\w+\s*=[^;]+;|typedef\s+(enum\s+logic\s*\[[^\]]+\]\s*\{[^}]*\}|logic\s+(signed\s+)?\[[^\]]+\]|struct\s+packed\s*\{[^}]*\})\s*\w+\s*;)");
  for (auto it = std::sregex_iterator(text.begin(), text.end(), any); it != std::sregex_iterator();
       ++it) {
    std::string statement = it->str();
    std::smatch match;
    if (std::regex_match(statement, match, param)) {
      constants_[match[1]] = eval(match[2]);
      continue;
    }

    // A typed constant keeps the bits of its declared width, sign-extended when signed.
    if (std::regex_match(statement, match, typed)) {
      const int64_t high = eval(match[2]);
      const int64_t low = eval(match[3]);
      const int bits = static_cast<int>((high > low ? high - low : low - high) + 1);
      if (bits > 63) throw std::runtime_error("constant wider than 63 bits in '" + statement + "'");
      const uint64_t mask = (uint64_t{1} << bits) - 1;
      int64_t value = static_cast<int64_t>(static_cast<uint64_t>(eval(match[5])) & mask);
      if (match[1].matched && ((value >> (bits - 1)) & 1)) value -= int64_t{1} << bits;
      constants_[match[4]] = value;
      continue;
    }
    if (!std::regex_match(statement, match, item))
      throw std::runtime_error("cannot read '" + statement + "'");
    std::string name = match[8];
    if (match[2].matched) {
      widths_[name] = static_cast<int>(eval(match[2]) - eval(match[3]) + 1);
    } else if (match[5].matched) {
      widths_[name] = static_cast<int>(eval(match[5]) - eval(match[6]) + 1);
    } else {
      std::vector<Member> members;
      std::string body = match[7];
      std::stringstream lines(body);
      std::string declaration;
      int total = 0;
      while (std::getline(lines, declaration, ';')) {
        if (declaration.find_first_not_of(" \t\r\n") == std::string::npos) continue;
        size_t last = declaration.find_last_not_of(" \t\r\n");
        size_t first = last;
        while (first > 0 && (std::isalnum(static_cast<unsigned char>(declaration[first - 1])) ||
                             declaration[first - 1] == '_'))
          --first;
        std::string field = declaration.substr(first, last - first + 1);
        std::string base;
        int bits = type_width(declaration.substr(0, first), base);
        members.push_back({base, field, bits});
        total += bits;
      }
      structs_[name] = members;
      widths_[name] = total;
    }
  }
}

int64_t Package::constant(const std::string& name) const {
  auto found = constants_.find(name);
  if (found == constants_.end()) throw std::runtime_error("no constant " + name + " in the package");
  return found->second;
}

int Package::width(const std::string& type_name) const {
  auto found = widths_.find(type_name);
  if (found == widths_.end()) throw std::runtime_error("no type " + type_name + " in the package");
  return found->second;
}

void Package::flatten(const std::string& struct_name, const std::string& prefix, int offset,
                      std::vector<Field>& out) const {
  const std::vector<Member>& members = structs_.at(struct_name);

  // The first member of a packed struct holds the most significant bits.
  int top = offset + widths_.at(struct_name);
  for (const Member& member : members) {
    top -= member.width;
    std::string path = prefix.empty() ? member.name : prefix + "." + member.name;
    if (structs_.count(member.type)) {
      flatten(member.type, path, top, out);
    } else {
      out.push_back({path, member.width, top});
    }
  }
}

const std::vector<Field>& Package::fields(const std::string& struct_name) const {
  auto cached = layouts_.find(struct_name);
  if (cached != layouts_.end()) return cached->second;
  if (!structs_.count(struct_name))
    throw std::runtime_error("no struct " + struct_name + " in the package");
  std::vector<Field> out;
  flatten(struct_name, "", 0, out);
  return layouts_[struct_name] = out;
}

// PACKED VALUES
Packed::Packed(const Package& package, const std::string& struct_name)
    : name_(struct_name),
      fields_(package.fields(struct_name)),
      done_(fields_.size(), false),
      bits_(package.width(struct_name)) {}

const Field& Packed::find(const std::string& path) const {
  for (size_t i = 0; i < fields_.size(); ++i)
    if (fields_[i].path == path) return fields_[i];
  throw std::runtime_error("no field " + path + " in " + name_);
}

void Packed::set(const std::string& path, uint64_t value) {
  const Field& field = find(path);
  if (field.width < 64 && (value >> field.width) != 0 &&
      (value >> (field.width - 1)) != (~uint64_t{0} >> (field.width - 1)))
    throw std::runtime_error("value does not fit " + name_ + "." + path);
  bits_.put(field.offset, field.width, value);
  done_[&field - fields_.data()] = true;
}

void Packed::set_wide(const std::string& path, const std::vector<uint32_t>& words) {
  const Field& field = find(path);
  for (int bit = 0; bit < field.width; bit += 32) {
    uint32_t word = static_cast<size_t>(bit / 32) < words.size() ? words[bit / 32] : 0u;
    int width = field.width - bit < 32 ? field.width - bit : 32;
    bits_.put(field.offset + bit, width, word);
  }
  done_[&field - fields_.data()] = true;
}

const Bits& Packed::bits() const {
  for (size_t i = 0; i < fields_.size(); ++i)
    if (!done_[i]) throw std::runtime_error("field " + name_ + "." + fields_[i].path + " never set");
  return bits_;
}

}  // namespace gdf_tlm
