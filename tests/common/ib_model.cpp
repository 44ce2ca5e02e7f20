// Reference model of imp_bscan, from its specification; see ib_model.h.
#include "ib_model.h"

#include <cstdio>

#include "iw_tap.h"

namespace ib {

const char* kind_name(CellKind kind) {
  switch (kind) {
    case kInput: return "input";
    case kOutput: return "output";
    case kOutEn: return "output-enable control";
    case kBidirData: return "bidirectional data";
    default: return "bidirectional control";
  }
}

// ---- Config -----------------------------------------------------------------------

CellKind Config::kind(int c) const {
  if (c < num_in) return kInput;
  c -= num_in;
  if (c < num_out) return kOutput;
  c -= num_out;
  if (c < num_out_en) return kOutEn;
  c -= num_out_en;
  return (c & 1) ? kBidirCtrl : kBidirData;
}

int Config::pin(int c) const {
  if (c < num_in) return c;
  c -= num_in;
  if (c < num_out) return c;
  c -= num_out;
  if (c < num_out_en) return c;
  c -= num_out_en;
  return c >> 1;
}

int Config::cell_index(CellKind kind, int pin) const {
  switch (kind) {
    case kInput: return pin;
    case kOutput: return num_in + pin;
    case kOutEn: return num_in + num_out + pin;
    case kBidirData: return num_in + num_out + num_out_en + 2 * pin;
    default: return num_in + num_out + num_out_en + 2 * pin + 1;
  }
}

int Config::position_of(int c) const {
  for (size_t p = 0; p < chain_order.size(); ++p)
    if (chain_order[p] == c) return int(p);
  return -1;
}

bool Config::validate(std::string& why) const {
  int n = length();
  if (num_in < 1 || num_in > 64 || num_out < 1 || num_out > 64 || num_bidir < 1 ||
      num_bidir > 64 || num_out_en < 1 || num_out_en > num_out || n > 256) {
    why = "a pin count is out of its legal range";
    return false;
  }
  if ((int)chain_order.size() != n || (int)safe.size() != n || (int)out_en_map.size() != num_out) {
    why = "CHAIN_ORDER, SAFE_VALUE or OUT_EN_MAP has the wrong number of fields";
    return false;
  }
  std::vector<bool> seen(n, false);
  for (int c : chain_order) {
    if (c < 0 || c >= n || seen[c]) {
      why = "CHAIN_ORDER is not a permutation";
      return false;
    }
    seen[c] = true;
  }
  std::vector<bool> used(num_out_en, false);
  for (int g : out_en_map) {
    if (g < 0 || g >= num_out_en) {
      why = "OUT_EN_MAP names an enable cell above NUM_OUT_EN";
      return false;
    }
    used[g] = true;
  }
  for (bool u : used)
    if (!u) {
      why = "OUT_EN_MAP leaves an enable cell unused";
      return false;
    }
  if (!(idcode & 1)) {
    why = "IDCODE_VALUE bit 0 is 0";
    return false;
  }
  return true;
}

Config Config::standard() {
  Config c;
  c.num_in = 4;
  c.num_out = 4;
  c.num_out_en = 1;
  c.num_bidir = 2;
  c.out_en_map = {0, 0, 0, 0};
  c.chain_order = {8, 4, 5, 6, 7, 12, 11, 10, 9, 3, 2, 1, 0};
  // SAFE_VALUE = 13'h004A: positions 1, 3 and 6 safe 1.
  c.safe.assign(13, false);
  c.safe[1] = c.safe[3] = c.safe[6] = true;
  c.idcode = kDefaultIdcode;
  return c;
}

Config Config::alternate() {
  Config c;
  c.num_in = 3;
  c.num_out = 5;
  c.num_out_en = 2;
  c.num_bidir = 1;
  // Cell indices: inputs 0-2, outputs 3-7, enables 8-9, bidirectional data 10 and
  // control 11.
  c.out_en_map = {1, 0, 1, 1, 0};
  c.chain_order = {10, 3, 8, 0, 7, 11, 5, 1, 9, 4, 2, 6};
  const int safe_bits[12] = {1, 0, 1, 1, 0, 1, 1, 0, 0, 1, 0, 1};
  c.safe.assign(safe_bits, safe_bits + 12);
  c.idcode = 0x5E3D2C1Bu;  // another legal IDCODE_VALUE (bit 0 set)
  return c;
}

Config Config::formula(int num_in, int num_out, int num_out_en, int num_bidir, int order_mul,
                       int order_add) {
  Config c;
  c.num_in = num_in;
  c.num_out = num_out;
  c.num_out_en = num_out_en;
  c.num_bidir = num_bidir;
  int n = c.length();
  c.out_en_map.clear();
  for (int k = 0; k < num_out; ++k) c.out_en_map.push_back(k % num_out_en);
  c.chain_order.clear();
  c.safe.clear();
  for (int p = 0; p < n; ++p) {
    c.chain_order.push_back((order_mul * p + order_add) % n);
    c.safe.push_back((5 * p + 1) % 3 == 0);
  }
  c.idcode = kDefaultIdcode;
  return c;
}

std::string Config::chain_order_literal() const {
  std::string s = std::to_string(8 * length()) + "'h";
  char buf[4];
  for (int p = length() - 1; p >= 0; --p) {
    std::snprintf(buf, sizeof buf, "%02X", chain_order[p] & 0xFF);
    s += buf;
  }
  return s;
}

std::string Config::safe_literal() const {
  std::string s = std::to_string(length()) + "'b";
  for (int p = length() - 1; p >= 0; --p) s += safe[p] ? '1' : '0';
  return s;
}

std::string Config::out_en_map_literal() const {
  std::string s = std::to_string(8 * num_out) + "'h";
  char buf[4];
  for (int k = num_out - 1; k >= 0; --k) {
    std::snprintf(buf, sizeof buf, "%02X", out_en_map[k] & 0xFF);
    s += buf;
  }
  return s;
}

std::string Pins::str() const {
  char buf[256];
  std::snprintf(buf, sizeof buf,
                "core_in %llX pad_out %llX pad_out_en %llX core_bidir_in %llX pad_bidir_out %llX "
                "pad_bidir_en %llX",
                (unsigned long long)core_in, (unsigned long long)pad_out,
                (unsigned long long)pad_out_en, (unsigned long long)core_bidir_in,
                (unsigned long long)pad_bidir_out, (unsigned long long)pad_bidir_en);
  return buf;
}

uint64_t pad_feedback(const Pins& pins, uint64_t board, int num_bidir) {
  uint64_t mask = num_bidir >= 64 ? ~uint64_t{0} : (uint64_t{1} << num_bidir) - 1;
  return ((pins.pad_bidir_en & pins.pad_bidir_out) | (~pins.pad_bidir_en & board)) & mask;
}

// ---- Chain ------------------------------------------------------------------------

Chain::Chain(const Config& config)
    : cfg_(config), shift_(config.length(), false), update_(config.length(), false) {
  position_.assign(config.length(), 0);
  for (int p = 0; p < config.length(); ++p) position_[config.chain_order[p]] = p;
  trst();
}

void Chain::trst() {
  for (int p = 0; p < cfg_.length(); ++p) shift_[p] = false;
  load_safe();
}

void Chain::load_safe() {
  for (int p = 0; p < cfg_.length(); ++p) update_[p] = has_update(p) ? bool(cfg_.safe[p]) : false;
}

bool Chain::capture_value(int p, const Inputs& in) const {
  int c = cfg_.chain_order[p];
  int n = cfg_.pin(c);
  switch (cfg_.kind(c)) {
    case kInput: return (in.pad_in >> n) & 1;
    case kOutput: return (in.core_out >> n) & 1;
    case kOutEn: return (in.core_out_en >> n) & 1;
    case kBidirData: return (in.pad_bidir_in >> n) & 1;
    default: return (in.core_bidir_en >> n) & 1;
  }
}

void Chain::capture(const Inputs& in) {
  for (int p = 0; p < cfg_.length(); ++p) shift_[p] = capture_value(p, in);
}

bool Chain::shift(bool tdi) {
  bool out = shift_[0];
  for (int p = 0; p + 1 < cfg_.length(); ++p) shift_[p] = shift_[p + 1];
  shift_[cfg_.length() - 1] = tdi;
  return out;
}

void Chain::update() {
  for (int p = 0; p < cfg_.length(); ++p)
    if (has_update(p)) update_[p] = shift_[p];
}

bool Chain::update_of(CellKind kind, int pin) const {
  return update_[position_[cfg_.cell_index(kind, pin)]];
}

Pins Chain::pins(const Modes& m, const Inputs& in) const {
  Pins out;
  out.core_in = in.pad_in;
  out.core_bidir_in = in.pad_bidir_in;
  bool from_update = m.extest || m.clamp || m.highz;
  for (int k = 0; k < cfg_.num_out; ++k) {
    int g = cfg_.out_en_map[k];
    bool data = from_update ? update_of(kOutput, k) : ((in.core_out >> k) & 1);
    bool en = m.highz ? false : from_update ? update_of(kOutEn, g) : ((in.core_out_en >> g) & 1);
    out.pad_out |= uint64_t(data) << k;
    out.pad_out_en |= uint64_t(en) << k;
  }
  for (int b = 0; b < cfg_.num_bidir; ++b) {
    bool data = from_update ? update_of(kBidirData, b) : ((in.core_bidir_out >> b) & 1);
    bool en = m.highz ? false : from_update ? update_of(kBidirCtrl, b) : ((in.core_bidir_en >> b) & 1);
    out.pad_bidir_out |= uint64_t(data) << b;
    out.pad_bidir_en |= uint64_t(en) << b;
  }
  return out;
}

// ---- Tap --------------------------------------------------------------------------

Tap::Tap(const Config& config, Host host)
    : cfg_(config), host_(host), chain_(config), id_shift_(config.idcode) {
  trst();
}

void Tap::trst() {
  state_ = iw::tap::kReset;
  ir_ = kIrIdcode;
  modes_ = Modes{};
  bypass_ = false;
  id_shift_ = cfg_.idcode;
  select_ = 0;
  sel_shift_ = 0;
  count_ = 0;
  chain_.trst();
  tdo_ = false;
  tdo_oe_ = false;
}

int Tap::length_of(uint32_t ir) const {
  if (host_ != kStandalone) {
    if (ir == kIrScanN) return kSelLen;
    if (ir == kIrIntest) return select_ == kChainDebug ? kDebugLen : 1;
    if (host_ == kWatchNoExt && (ir == kIrExtest || ir == kIrSample)) return 1;
  }
  return dr_length(ir, cfg_);
}

Modes Tap::decode(uint32_t ir) {
  Modes m;
  m.extest = ir == kIrExtest;
  m.clamp = ir == kIrClamp;
  m.highz = ir == kIrHighz;
  return m;
}

int Tap::dr_length(uint32_t ir, const Config& config) {
  if (ir == kIrExtest || ir == kIrSample) return config.length();
  if (ir == kIrIdcode) return 32;
  return 1;
}

bool Tap::selected_bit0() const {
  if (state_ == iw::tap::kShiftIr) return ir_shift_ & 1;
  if (boundary_selected()) return chain_.tdo();
  if (ir_ == kIrIdcode) return id_shift_ & 1;
  if (host_ != kStandalone && ir_ == kIrScanN) return sel_shift_ & 1;
  return bypass_;
}

void Tap::rising(bool tms, bool tdi, const Inputs& in) {
  using namespace iw::tap;
  switch (state_) {
    case kCaptureIr: ir_shift_ = kIrCapture; break;
    case kShiftIr: ir_shift_ = (ir_shift_ >> 1) | (uint32_t(tdi) << (kIrLen - 1)); break;
    case kCaptureDr:
      count_ = 0;
      if (boundary_selected()) chain_.capture(in);
      else if (ir_ == kIrIdcode) id_shift_ = cfg_.idcode;
      else if (host_ != kStandalone && ir_ == kIrScanN) sel_shift_ = kSelCapture;
      else bypass_ = false;
      break;
    case kShiftDr:
      if (count_ < 63) ++count_;
      if (boundary_selected()) chain_.shift(tdi);
      else if (ir_ == kIrIdcode) id_shift_ = (id_shift_ >> 1) | (uint32_t(tdi) << 31);
      else if (host_ != kStandalone && ir_ == kIrScanN)
        sel_shift_ = (sel_shift_ >> 1) | (uint32_t(tdi) << (kSelLen - 1));
      else bypass_ = tdi;
      break;
    default: break;
  }
  state_ = iw::tap::next(state_, tms);
}

void Tap::falling() {
  using namespace iw::tap;
  tdo_ = selected_bit0();
  tdo_oe_ = state_ == kShiftDr || state_ == kShiftIr;
  if (state_ == kUpdateIr) {
    ir_ = ir_shift_;
    modes_ = host_ == kWatchNoExt ? Modes{} : decode(ir_);
  } else if (state_ == kUpdateDr) {
    if (boundary_selected()) chain_.update();
    if (host_ != kStandalone && ir_ == kIrScanN && count_ == kSelLen) select_ = sel_shift_;
  } else if (state_ == kReset) {
    ir_ = kIrIdcode;
    modes_ = Modes{};
    select_ = 0;
    // Without the port its reset output is 0: the chain's update stage holds.
    if (host_ != kWatchNoExt) chain_.load_safe();
  }
}

}  // namespace ib
