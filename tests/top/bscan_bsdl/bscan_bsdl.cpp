// The BSDL description (doc/imp_bscan.bsd) against imp_bscan at its pins: the
// instruction length and capture, every opcode's register length, IDCODE, the
// boundary length (a marker shifted through), and for every cell of
// BOUNDARY_REGISTER its position and kind: the pin it observes (SAMPLE/PRELOAD, one
// input toggled at a time) or drives (EXTEST, one bit toggled at a time), the enables
// a control cell switches and their disable value, and the safe values after
// Test-Logic-Reset. The file is also compared with the specification's default
// configuration table. Port names follow the file's own header: PAD_IN(i) is
// pad_in_i[i], PAD_OUT(k) pad_out_o[k] with pad_out_en_o[k], PAD_BIO(b)
// pad_bidir_{out,en}_o[b] and pad_bidir_in_i[b]. The lockstep model of ib_bench.h
// runs underneath, as in every imp_bscan bench.
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vimp_bscan.h"
#include "ib_bench.h"
#include "ib_bsdl.h"
#include "ib_model.h"

namespace {

using ib::Config;
using Bench = ib::Bench<Vimp_bscan>;

struct Port {
  enum Kind { kNone, kIn, kOut, kBio } kind = kNone;
  int index = -1;
};

Port parse_port(const std::string& text) {
  Port p;
  size_t open = text.find('('), close = text.find(')');
  if (open == std::string::npos || close == std::string::npos || close < open) return p;
  std::string name = ib::bsdl_detail::upper(ib::bsdl_detail::trim(text.substr(0, open)));
  int idx;
  if (!ib::bsdl_detail::to_int(text.substr(open + 1, close - open - 1), idx)) return p;
  p.index = idx;
  if (name == "PAD_IN") p.kind = Port::kIn;
  else if (name == "PAD_OUT") p.kind = Port::kOut;
  else if (name == "PAD_BIO") p.kind = Port::kBio;
  return p;
}

uint32_t opcode_value(const std::string& bits) {
  uint32_t v = 0;
  for (char c : bits) v = (v << 1) | uint32_t(c == '1');
  return v;
}

class Test {
 public:
  Test(int argc, char** argv) : b_(argc, argv, "bscan_bsdl", Config::standard()) {}

  int run() {
    b_.start();
    std::string path = b_.args.str("bsdl", "doc/imp_bscan.bsd");
    bsdl_ = ib::read_bsdl(path);
    for (const std::string& e : bsdl_.errors) b_.chk.fail("BSDL %s: %s", path.c_str(), e.c_str());
    IW_CHECK(b_.chk, bsdl_.errors.empty(), "BSDL file parsed without error");
    if (!bsdl_.errors.empty()) return b_.finish();
    std::printf("BSDL %s: entity %s, IR %d bits, %zu opcodes, BOUNDARY_LENGTH %d, %zu cells\n",
                path.c_str(), bsdl_.entity.c_str(), bsdl_.instruction_length, bsdl_.opcodes.size(),
                bsdl_.boundary_length, bsdl_.cells.size());
    L_ = bsdl_.boundary_length;
    if (!structure()) return b_.finish();
    against_specification();
    instructions();
    length();
    cells();
    safe_values();
    std::printf("MEASURE bsdl_cells_checked=%d boundary_length=%d\n", cells_checked_, measured_);
    return b_.finish();
  }

 private:
  // The cell list itself: numbers 0 .. BOUNDARY_LENGTH-1, each once; control cells
  // named by ccell exist and are CONTROL cells; every port is known.
  bool structure() {
    bool ok = int(bsdl_.cells.size()) == L_;
    IW_CHECK(b_.chk, ok, "BOUNDARY_REGISTER has %zu cells, BOUNDARY_LENGTH %d", bsdl_.cells.size(), L_);
    by_num_.assign(L_, nullptr);
    for (const auto& c : bsdl_.cells) {
      bool in_range = c.num >= 0 && c.num < L_ && !by_num_[c.num];
      IW_CHECK(b_.chk, in_range, "cell number %d out of range or repeated", c.num);
      if (!in_range) {
        ok = false;
        continue;
      }
      by_num_[c.num] = &c;
    }
    if (!ok) return false;
    for (const auto& c : bsdl_.cells) {
      if (c.function == "CONTROL") {
        IW_CHECK(b_.chk, c.port == "*", "control cell %d names port %s", c.num, c.port.c_str());
        continue;
      }
      Port p = parse_port(c.port);
      bool known = (c.function == "INPUT" && p.kind == Port::kIn) ||
                   (c.function == "OUTPUT3" && p.kind == Port::kOut) ||
                   (c.function == "BIDIR" && p.kind == Port::kBio);
      IW_CHECK(b_.chk, known, "cell %d: function %s on port %s is not one this block has", c.num,
               c.function.c_str(), c.port.c_str());
      if (c.function != "INPUT") {
        bool ctl = c.ccell >= 0 && c.ccell < L_ && by_num_[c.ccell]->function == "CONTROL" &&
                   (c.disval == 0 || c.disval == 1) && c.rslt == "Z";
        IW_CHECK(b_.chk, ctl, "cell %d: control cell %d, disable value %d, result %s", c.num,
                 c.ccell, c.disval, c.rslt.c_str());
        if (!ctl) ok = false;
      }
    }
    return ok;
  }

  // The file against the specification's default configuration table.
  void against_specification() {
    const Config& cfg = b_.cfg;
    IW_CHECK(b_.chk, L_ == cfg.length(), "BOUNDARY_LENGTH %d, the specification's L %d", L_,
             cfg.length());
    if (L_ != cfg.length()) return;
    for (int p = 0; p < L_; ++p) {
      const ib::BsdlCell& c = *by_num_[p];
      int idx = cfg.chain_order[p];
      ib::CellKind kind = cfg.kind(idx);
      int pin = cfg.pin(idx);
      std::string want_kind, want_port = "*", want_fn;
      char buf[32];
      switch (kind) {
        case ib::kInput: want_kind = "BC_4"; want_fn = "INPUT"; std::snprintf(buf, sizeof buf, "PAD_IN(%d)", pin); want_port = buf; break;
        case ib::kOutput: want_kind = "BC_1"; want_fn = "OUTPUT3"; std::snprintf(buf, sizeof buf, "PAD_OUT(%d)", pin); want_port = buf; break;
        case ib::kBidirData: want_kind = "BC_7"; want_fn = "BIDIR"; std::snprintf(buf, sizeof buf, "PAD_BIO(%d)", pin); want_port = buf; break;
        default: want_kind = "BC_1"; want_fn = "CONTROL"; break;
      }
      std::string want_safe = kind == ib::kInput ? "X" : cfg.safe[p] ? "1" : "0";
      bool same = c.kind == want_kind && ib::bsdl_detail::upper(c.port) == want_port &&
                  c.function == want_fn && c.safe == want_safe;
      IW_CHECK(b_.chk, same, "cell %d: BSDL (%s, %s, %s, %s), specification (%s, %s, %s, %s)", p,
               c.kind.c_str(), c.port.c_str(), c.function.c_str(), c.safe.c_str(), want_kind.c_str(),
               want_port.c_str(), want_fn.c_str(), want_safe.c_str());
      if (kind == ib::kOutput || kind == ib::kBidirData) {
        int ctl_idx = kind == ib::kOutput ? cfg.cell_index(ib::kOutEn, cfg.out_en_map[pin])
                                          : cfg.cell_index(ib::kBidirCtrl, pin);
        IW_CHECK(b_.chk, c.ccell == cfg.position_of(ctl_idx) && c.disval == 0,
                 "cell %d: BSDL control cell %d disable %d, specification control cell %d disable 0",
                 p, c.ccell, c.disval, cfg.position_of(ctl_idx));
      }
    }
  }

  int opcode(const char* name) {
    auto it = bsdl_.opcodes.find(name);
    IW_CHECK(b_.chk, it != bsdl_.opcodes.end(), "BSDL has no %s opcode", name);
    return it == bsdl_.opcodes.end() ? -1 : int(opcode_value(it->second));
  }

  // Instruction register length and capture, every opcode's register, IDCODE.
  void instructions() {
    // 8 zeros, a one, 11 zeros: the one leaves after as many bits as the IR is long.
    b_.tms_reset();
    int id = b_.jtag.ir_scan(1u << 8, 20);
    b_.run();
    const auto& s = b_.jtag.scan(id);
    int ir_len = -1;
    for (size_t i = 8; i < s.tdo.size(); ++i)
      if (s.tdo[i]) {
        ir_len = int(i - 8);
        break;
      }
    IW_CHECK(b_.chk, ir_len == bsdl_.instruction_length, "IR length %d, BSDL INSTRUCTION_LENGTH %d",
             ir_len, bsdl_.instruction_length);
    uint32_t cap = uint32_t(ib::lsb_value(s.tdo, 0, bsdl_.instruction_length));
    IW_CHECK(b_.chk, cap == opcode_value(bsdl_.ir_capture), "IR capture 0x%X, BSDL INSTRUCTION_CAPTURE %s",
             cap, bsdl_.ir_capture.c_str());
    b_.tms_reset();
    // Every code of every opcode name.
    std::string text;
    {
      std::ifstream f(b_.args.str("bsdl", "doc/imp_bscan.bsd"));
      std::stringstream ss;
      ss << f.rdbuf();
      text = ib::bsdl_detail::strip_comments(ss.str());
    }
    std::string value, str;
    ib::bsdl_detail::attribute(text, "INSTRUCTION_OPCODE", value);
    ib::bsdl_detail::strings(value, str);
    std::set<uint32_t> covered;
    size_t i = 0;
    while (i < str.size()) {
      size_t open = str.find('(', i), close = str.find(')', open);
      if (open == std::string::npos || close == std::string::npos) break;
      std::string name = ib::bsdl_detail::upper(ib::bsdl_detail::trim(str.substr(i, open - i)));
      if (!name.empty() && name[0] == ',') name = ib::bsdl_detail::trim(name.substr(1));
      for (const std::string& code : ib::bsdl_detail::split_fields(str.substr(open + 1, close - open - 1))) {
        uint32_t op = opcode_value(code);
        covered.insert(op);
        int want = name == "EXTEST" || name == "SAMPLE" || name == "PRELOAD" ? L_
                   : name == "IDCODE"                                         ? 32
                                                                              : 1;
        b_.ir(op);
        int got = b_.measure_length();
        IW_CHECK(b_.chk, got == want, "opcode %s (%s): register length %d, expected %d", name.c_str(),
                 code.c_str(), got, want);
        if (name == "IDCODE" && !bsdl_.idcode.empty()) {
          std::vector<bool> out = b_.dr(std::vector<bool>(32, false));
          bool match = out.size() == 32;
          for (int bit = 0; bit < 32 && match; ++bit) {
            char c = bsdl_.idcode[31 - bit];
            match = c == 'X' || (c == '1') == bool(out[bit]);
          }
          IW_CHECK(b_.chk, match, "IDCODE captured 0x%08llX, BSDL IDCODE_REGISTER %s",
                   (unsigned long long)ib::lsb_value(out, 0, 32), bsdl_.idcode.c_str());
        }
        b_.tms_reset();
      }
      i = close + 1;
    }
    IW_CHECK(b_.chk, covered.size() == (size_t(1) << bsdl_.instruction_length),
             "BSDL opcodes cover %zu of the %d codes", covered.size(), 1 << bsdl_.instruction_length);
  }

  void length() {
    b_.ir(uint32_t(opcode("SAMPLE")));
    measured_ = b_.measure_length();
    IW_CHECK(b_.chk, measured_ == L_, "boundary register: a marker takes %d shifts, BOUNDARY_LENGTH %d",
             measured_, L_);
  }

  // ---- Per cell ----------------------------------------------------------------------
  // SAMPLE/PRELOAD capture with the given inputs.
  std::vector<bool> sample(const ib::Inputs& in, uint64_t board) {
    b_.set_inputs(in, board);
    return b_.dr(std::vector<bool>(L_, false));
  }
  // Positions where two captures differ.
  static std::vector<int> diff(const std::vector<bool>& a, const std::vector<bool>& c) {
    std::vector<int> d;
    for (size_t p = 0; p < a.size() && p < c.size(); ++p)
      if (a[p] != c[p]) d.push_back(int(p));
    return d;
  }
  static std::string list(const std::vector<int>& v) {
    std::string s;
    for (int x : v) s += std::to_string(x) + " ";
    return s.empty() ? "none" : s;
  }
  // EXTEST of a pattern; returns the pins.
  ib::Pins drive(const std::vector<bool>& P) {
    b_.dr(P);
    return b_.dut_pins();
  }

  void cells() {
    const uint32_t sample_op = uint32_t(opcode("SAMPLE")), extest_op = uint32_t(opcode("EXTEST"));
    // Observation: toggle one input at a time under SAMPLE/PRELOAD; exactly the
    // cell that the BSDL places on it must change. BC_4 and BC_7 observe the pin,
    // BC_1 on an output the core's data (the system-logic side).
    b_.ir(sample_op);
    ib::Inputs base = b_.random_inputs();
    // Bidirectional pins undriven (core enables 0) so that the board's level reaches
    // the pin.
    base.core_bidir_en = 0;
    uint64_t board = b_.rng.bits(64);
    for (const auto& c : bsdl_.cells) {
      if (c.function == "CONTROL") continue;
      Port port = parse_port(c.port);
      ib::Inputs flip = base;
      uint64_t flip_board = board;
      const char* what = "";
      if (port.kind == Port::kIn) {
        flip.pad_in ^= uint64_t{1} << port.index;
        what = "pad_in_i";
      } else if (port.kind == Port::kOut) {
        flip.core_out ^= uint64_t{1} << port.index;
        what = "core_out_i";
      } else {
        flip_board ^= uint64_t{1} << port.index;
        what = "the undriven pad_bidir_in_i";
      }
      std::vector<bool> a = sample(base, board), z = sample(flip, flip_board);
      std::vector<int> d = diff(a, z);
      IW_CHECK(b_.chk, d.size() == 1 && d[0] == c.num,
               "cell %d (%s %s %s): toggling %s[%d] changed capture positions %s", c.num,
               c.kind.c_str(), c.function.c_str(), c.port.c_str(), what, port.index, list(d).c_str());
      ++cells_checked_;
    }
    // Control cells observe the core's enables: toggle each core enable.
    for (const auto& c : bsdl_.cells) {
      if (c.function != "CONTROL") continue;
      // The core enable of the ports this cell controls: all outputs on one enable
      // share it, so pick the first port that names this cell.
      const ib::BsdlCell* served = nullptr;
      for (const auto& o : bsdl_.cells)
        if (o.ccell == c.num && o.function != "INPUT") {
          served = &o;
          break;
        }
      IW_CHECK(b_.chk, served != nullptr, "control cell %d controls no port", c.num);
      if (!served) continue;
      Port port = parse_port(served->port);
      ib::Inputs flip = base;
      int enable = -1;
      if (port.kind == Port::kOut) {
        // pad_out_en follows core_out_en of the output's enable group; find the core
        // enable bit that moves this output's enable in function mode.
        for (int g = 0; g < b_.cfg.num_out_en; ++g) {
          ib::Inputs t = base;
          t.core_out_en ^= uint64_t{1} << g;
          b_.set_inputs(base, board);
          uint64_t e0 = b_.dut_pins().pad_out_en;
          b_.set_inputs(t, board);
          uint64_t e1 = b_.dut_pins().pad_out_en;
          if (((e0 ^ e1) >> port.index) & 1) enable = g;
        }
        IW_CHECK(b_.chk, enable >= 0, "no core_out_en_i bit moves pad_out_en_o[%d]", port.index);
        if (enable < 0) continue;
        flip.core_out_en ^= uint64_t{1} << enable;
      } else {
        flip.core_bidir_en ^= uint64_t{1} << port.index;
      }
      // The pad feedback may move a BIDIR cell too when its enable toggles: compare the
      // control position only, and every position other than BIDIR data cells.
      std::vector<bool> a = sample(base, board), z = sample(flip, board);
      std::vector<int> d = diff(a, z);
      std::vector<int> others;
      for (int p : d)
        if (p != c.num && by_num_[p]->function != "BIDIR") others.push_back(p);
      bool hit = false;
      for (int p : d) hit = hit || p == c.num;
      IW_CHECK(b_.chk, hit && others.empty(),
               "control cell %d: toggling the core enable of %s changed capture positions %s",
               c.num, served->port.c_str(), list(d).c_str());
      ++cells_checked_;
    }

    // Drive: EXTEST from a base pattern with every control enabling; toggle each bit.
    b_.ir(extest_op);
    std::vector<bool> P(L_);
    for (int p = 0; p < L_; ++p) P[p] = b_.rng.chance(0.5);
    for (const auto& c : bsdl_.cells)
      if (c.function != "INPUT" && c.ccell >= 0) P[c.ccell] = !c.disval;
    ib::Pins base_pins = drive(P);
    for (const auto& c : bsdl_.cells) {
      std::vector<bool> Q = P;
      Q[c.num] = !Q[c.num];
      ib::Pins got = drive(Q);
      uint64_t d_out = got.pad_out ^ base_pins.pad_out, d_oe = got.pad_out_en ^ base_pins.pad_out_en,
               d_bio = got.pad_bidir_out ^ base_pins.pad_bidir_out,
               d_ben = got.pad_bidir_en ^ base_pins.pad_bidir_en;
      uint64_t w_out = 0, w_oe = 0, w_bio = 0, w_ben = 0;
      Port port = parse_port(c.port);
      if (c.function == "OUTPUT3") w_out = uint64_t{1} << port.index;
      if (c.function == "BIDIR") w_bio = uint64_t{1} << port.index;
      if (c.function == "CONTROL")
        for (const auto& o : bsdl_.cells)
          if (o.ccell == c.num) {
            Port op = parse_port(o.port);
            if (o.function == "OUTPUT3") w_oe |= uint64_t{1} << op.index;
            if (o.function == "BIDIR") w_ben |= uint64_t{1} << op.index;
          }
      IW_CHECK(b_.chk, d_out == w_out && d_oe == w_oe && d_bio == w_bio && d_ben == w_ben,
               "EXTEST, cell %d (%s %s %s) toggled: pad_out/oe/bidir_out/bidir_en moved "
               "%llX/%llX/%llX/%llX, BSDL says %llX/%llX/%llX/%llX",
               c.num, c.kind.c_str(), c.function.c_str(), c.port.c_str(), (unsigned long long)d_out,
               (unsigned long long)d_oe, (unsigned long long)d_bio, (unsigned long long)d_ben,
               (unsigned long long)w_out, (unsigned long long)w_oe, (unsigned long long)w_bio,
               (unsigned long long)w_ben);
      // The level driven is the bit shifted in; a control cell at its disable value
      // turns its pins off.
      if (c.function == "OUTPUT3")
        IW_CHECK(b_.chk, ((got.pad_out >> port.index) & 1) == Q[c.num] &&
                             ((got.pad_out_en >> port.index) & 1),
                 "EXTEST cell %d: pad_out_o[%d] %d enable %d, expected %d driven", c.num,
                 port.index, int((got.pad_out >> port.index) & 1),
                 int((got.pad_out_en >> port.index) & 1), int(Q[c.num]));
      if (c.function == "BIDIR")
        IW_CHECK(b_.chk, ((got.pad_bidir_out >> port.index) & 1) == Q[c.num] &&
                             ((got.pad_bidir_en >> port.index) & 1),
                 "EXTEST cell %d: pad_bidir_out_o[%d] %d enable %d, expected %d driven", c.num,
                 port.index, int((got.pad_bidir_out >> port.index) & 1),
                 int((got.pad_bidir_en >> port.index) & 1), int(Q[c.num]));
      if (c.function == "CONTROL") {
        bool disabled = Q[c.num] == bool(by_disval(c.num));
        bool all_off = (got.pad_out_en & w_oe) == 0 && (got.pad_bidir_en & w_ben) == 0;
        IW_CHECK(b_.chk, disabled && all_off, "EXTEST control cell %d at its disable value: "
                 "enables %llX/%llX still on", c.num, (unsigned long long)(got.pad_out_en & w_oe),
                 (unsigned long long)(got.pad_bidir_en & w_ben));
      }
    }
    // BC_7 reads back the level it drives.
    for (const auto& c : bsdl_.cells) {
      if (c.function != "BIDIR") continue;
      for (int v = 0; v < 2; ++v) {
        std::vector<bool> Q = P;
        Q[c.num] = v;
        b_.dr(Q);
        std::vector<bool> out = b_.dr(Q);
        IW_CHECK(b_.chk, out.size() == size_t(L_) && out[c.num] == bool(v),
                 "EXTEST BIDIR cell %d drives %d and captures %d", c.num, v,
                 out.size() == size_t(L_) ? int(out[c.num]) : -1);
      }
    }
  }
  int by_disval(int ccell) const {
    for (const auto& o : bsdl_.cells)
      if (o.ccell == ccell) return o.disval;
    return -1;
  }

  // Safe values: Test-Logic-Reset loads them; EXTEST then drives them.
  void safe_values() {
    b_.tms_reset();
    b_.ir(uint32_t(opcode("EXTEST")));
    ib::Pins got = b_.dut_pins();
    for (const auto& c : bsdl_.cells) {
      if (c.safe == "X") continue;
      bool s = c.safe == "1";
      Port port = parse_port(c.port);
      if (c.function == "OUTPUT3")
        IW_CHECK(b_.chk, ((got.pad_out >> port.index) & 1) == s, "safe value of cell %d: pad_out_o[%d] %d, BSDL %d",
                 c.num, port.index, int((got.pad_out >> port.index) & 1), s);
      if (c.function == "BIDIR")
        IW_CHECK(b_.chk, ((got.pad_bidir_out >> port.index) & 1) == s,
                 "safe value of cell %d: pad_bidir_out_o[%d] %d, BSDL %d", c.num, port.index,
                 int((got.pad_bidir_out >> port.index) & 1), s);
      if (c.function == "CONTROL")
        for (const auto& o : bsdl_.cells)
          if (o.ccell == c.num) {
            Port op = parse_port(o.port);
            bool on = s != bool(o.disval);
            uint64_t en = o.function == "OUTPUT3" ? got.pad_out_en : got.pad_bidir_en;
            IW_CHECK(b_.chk, bool((en >> op.index) & 1) == on,
                     "safe value of control cell %d: enable of %s %d, expected %d", c.num,
                     o.port.c_str(), int((en >> op.index) & 1), on);
          }
    }
    b_.tms_reset();
  }

  Bench b_;
  ib::Bsdl bsdl_;
  std::vector<const ib::BsdlCell*> by_num_;
  int L_ = 0, cells_checked_ = 0, measured_ = -1;
};

}  // namespace

int main(int argc, char** argv) {
  Test test(argc, argv);
  return test.run();
}
