// A small reader of the BSDL attributes that a boundary-scan test needs: the
// instruction length and opcodes, the IDCODE register, BOUNDARY_LENGTH and the
// BOUNDARY_REGISTER cell list (IEEE 1149.1 BSDL syntax). Any line of these attributes
// it cannot parse is an error: a check that cannot read its input fails.
#pragma once

#include <cctype>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

namespace ib {

struct BsdlCell {
  int num = -1;           // cell number, 0 nearest TDO
  std::string kind;       // BC_1, BC_2, ... as written, upper case
  std::string port;       // port name with any index, "*" for none
  std::string function;   // INPUT, OUTPUT2, OUTPUT3, CONTROL, CONTROLR, BIDIR, INTERNAL, ...
  std::string safe;       // 0, 1 or X
  int ccell = -1;         // control cell, -1 when absent
  int disval = -1;        // disable value, -1 when absent
  std::string rslt;       // disable result (Z, WEAK0, ...), empty when absent
};

struct Bsdl {
  std::string entity;
  int instruction_length = -1;
  std::map<std::string, std::string> opcodes;  // name -> bit string as written (MSB first)
  std::string idcode;                          // 32 characters, MSB first, may hold X
  std::string ir_capture;                      // INSTRUCTION_CAPTURE, MSB first
  int boundary_length = -1;
  std::vector<BsdlCell> cells;                 // in the order written
  std::vector<std::string> errors;
};

namespace bsdl_detail {

inline std::string upper(std::string s) {
  for (char& c : s) c = char(std::toupper((unsigned char)c));
  return s;
}
inline std::string trim(const std::string& s) {
  size_t a = s.find_first_not_of(" \t\r\n");
  if (a == std::string::npos) return "";
  size_t b = s.find_last_not_of(" \t\r\n");
  return s.substr(a, b - a + 1);
}

// The text with "--" comments removed (outside string literals).
inline std::string strip_comments(const std::string& text) {
  std::string out;
  bool in_string = false;
  for (size_t i = 0; i < text.size(); ++i) {
    char c = text[i];
    if (c == '"') in_string = !in_string;
    if (c == '\n') in_string = false;
    if (!in_string && c == '-' && i + 1 < text.size() && text[i + 1] == '-') {
      while (i < text.size() && text[i] != '\n') ++i;
      out.push_back('\n');
      continue;
    }
    out.push_back(c);
  }
  return out;
}

// The statement "attribute NAME of ENTITY : entity is VALUE;" : VALUE, or "" when absent.
inline bool attribute(const std::string& text, const std::string& name, std::string& value) {
  std::string up = upper(text);
  std::string key = "ATTRIBUTE " + upper(name) + " ";
  size_t at = 0;
  for (;;) {
    at = up.find(key, at);
    if (at == std::string::npos) return false;
    size_t is = up.find(" IS", at);
    size_t semi = up.find(';', at);
    if (is == std::string::npos || semi == std::string::npos || is > semi) {
      at += key.size();
      continue;
    }
    // The ';' that ends the statement lies outside string literals.
    size_t i = is + 3;
    bool in_string = false;
    for (; i < text.size(); ++i) {
      if (text[i] == '"') in_string = !in_string;
      if (!in_string && text[i] == ';') break;
    }
    value = trim(text.substr(is + 3, i - is - 3));
    return true;
  }
}

// Concatenated string literals ("a" & "b") to one string; false on anything else.
inline bool strings(const std::string& value, std::string& out) {
  out.clear();
  size_t i = 0;
  bool expect_string = true;
  while (i < value.size()) {
    char c = value[i];
    if (std::isspace((unsigned char)c)) {
      ++i;
      continue;
    }
    if (expect_string && c == '"') {
      size_t end = value.find('"', i + 1);
      if (end == std::string::npos) return false;
      out += value.substr(i + 1, end - i - 1);
      i = end + 1;
      expect_string = false;
      continue;
    }
    if (!expect_string && c == '&') {
      ++i;
      expect_string = true;
      continue;
    }
    return false;
  }
  return !expect_string;
}

inline bool to_int(const std::string& s, int& v) {
  std::string t = trim(s);
  if (t.empty() || t.find_first_not_of("0123456789") != std::string::npos) return false;
  v = std::stoi(t);
  return true;
}

// Fields of one "num (a, b, c, ...)" entry split at top-level commas.
inline std::vector<std::string> split_fields(const std::string& body) {
  std::vector<std::string> fields;
  std::string cur;
  int depth = 0;
  for (char c : body) {
    if (c == '(') ++depth;
    if (c == ')') --depth;
    if (c == ',' && depth == 0) {
      fields.push_back(trim(cur));
      cur.clear();
      continue;
    }
    cur.push_back(c);
  }
  fields.push_back(trim(cur));
  return fields;
}

}  // namespace bsdl_detail

inline Bsdl read_bsdl(const std::string& path) {
  using namespace bsdl_detail;
  Bsdl b;
  std::ifstream file(path);
  if (!file) {
    b.errors.push_back("cannot open " + path);
    return b;
  }
  std::stringstream ss;
  ss << file.rdbuf();
  std::string text = strip_comments(ss.str());
  std::string up = upper(text);

  size_t ent = up.find("ENTITY ");
  if (ent != std::string::npos) {
    std::istringstream words(text.substr(ent + 7));
    words >> b.entity;
  } else {
    b.errors.push_back("no entity");
  }

  std::string value, str;
  if (!attribute(text, "INSTRUCTION_LENGTH", value) || !to_int(value, b.instruction_length))
    b.errors.push_back("INSTRUCTION_LENGTH missing or not a number: '" + value + "'");

  if (!attribute(text, "INSTRUCTION_OPCODE", value) || !strings(value, str)) {
    b.errors.push_back("INSTRUCTION_OPCODE missing or not a string");
  } else {
    // "NAME (bits, bits), NAME (bits)"
    size_t i = 0;
    while (i < str.size()) {
      size_t open = str.find('(', i);
      if (open == std::string::npos) {
        if (!trim(str.substr(i)).empty() && trim(str.substr(i)) != ",")
          b.errors.push_back("INSTRUCTION_OPCODE: trailing text '" + str.substr(i) + "'");
        break;
      }
      size_t close = str.find(')', open);
      if (close == std::string::npos) {
        b.errors.push_back("INSTRUCTION_OPCODE: unclosed '('");
        break;
      }
      std::string name = upper(trim(str.substr(i, open - i)));
      if (!name.empty() && name[0] == ',') name = trim(name.substr(1));
      std::vector<std::string> codes = split_fields(str.substr(open + 1, close - open - 1));
      if (name.empty() || codes.empty())
        b.errors.push_back("INSTRUCTION_OPCODE: bad entry near '" + str.substr(i, close - i) + "'");
      else
        b.opcodes[name] = codes[0];
      for (const std::string& code : codes)
        if (int(code.size()) != b.instruction_length ||
            code.find_first_not_of("01") != std::string::npos)
          b.errors.push_back("INSTRUCTION_OPCODE: " + name + " code '" + code +
                             "' is not INSTRUCTION_LENGTH bits of 0 and 1");
      i = close + 1;
    }
  }

  if (!attribute(text, "INSTRUCTION_CAPTURE", value) || !strings(value, b.ir_capture) ||
      int(b.ir_capture.size()) != b.instruction_length)
    b.errors.push_back("INSTRUCTION_CAPTURE missing or not INSTRUCTION_LENGTH bits");

  if (attribute(text, "IDCODE_REGISTER", value)) {
    if (!strings(value, str)) {
      b.errors.push_back("IDCODE_REGISTER is not a string");
    } else {
      for (char c : str)
        if (!std::isspace((unsigned char)c)) b.idcode.push_back(char(std::toupper((unsigned char)c)));
      if (b.idcode.size() != 32 || b.idcode.find_first_not_of("01X") != std::string::npos)
        b.errors.push_back("IDCODE_REGISTER is not 32 bits: '" + b.idcode + "'");
    }
  }

  if (!attribute(text, "BOUNDARY_LENGTH", value) || !to_int(value, b.boundary_length))
    b.errors.push_back("BOUNDARY_LENGTH missing or not a number: '" + value + "'");

  if (!attribute(text, "BOUNDARY_REGISTER", value) || !strings(value, str)) {
    b.errors.push_back("BOUNDARY_REGISTER missing or not a string");
    return b;
  }
  size_t i = 0;
  while (i < str.size()) {
    while (i < str.size() && (std::isspace((unsigned char)str[i]) || str[i] == ',')) ++i;
    if (i >= str.size()) break;
    size_t open = str.find('(', i);
    int num;
    if (open == std::string::npos || !to_int(str.substr(i, open - i), num)) {
      b.errors.push_back("BOUNDARY_REGISTER: cannot parse near '" + str.substr(i, 40) + "'");
      break;
    }
    int depth = 0;
    size_t close = open;
    for (; close < str.size(); ++close) {
      if (str[close] == '(') ++depth;
      if (str[close] == ')' && --depth == 0) break;
    }
    if (close >= str.size()) {
      b.errors.push_back("BOUNDARY_REGISTER: unclosed cell " + std::to_string(num));
      break;
    }
    std::vector<std::string> f = split_fields(str.substr(open + 1, close - open - 1));
    BsdlCell cell;
    cell.num = num;
    if (f.size() != 4 && f.size() != 7) {
      b.errors.push_back("BOUNDARY_REGISTER: cell " + std::to_string(num) + " has " +
                         std::to_string(f.size()) + " fields, expected 4 or 7");
    } else {
      cell.kind = upper(f[0]);
      cell.port = f[1];
      cell.function = upper(f[2]);
      cell.safe = upper(f[3]);
      if (f.size() == 7) {
        if (!to_int(f[4], cell.ccell) || !to_int(f[5], cell.disval))
          b.errors.push_back("BOUNDARY_REGISTER: cell " + std::to_string(num) +
                             " control cell or disable value is not a number");
        cell.rslt = upper(f[6]);
      }
      if (cell.safe != "0" && cell.safe != "1" && cell.safe != "X")
        b.errors.push_back("BOUNDARY_REGISTER: cell " + std::to_string(num) + " safe value '" +
                           cell.safe + "'");
    }
    b.cells.push_back(cell);
    i = close + 1;
  }
  return b;
}

}  // namespace ib
