// Reference model of the imp-watch system domain, written from the specification
// (doc/spec.rst), section by section; see iw_model.h for the interface.
#include "iw_model.h"

namespace iw {

// ---- Watchpoint unit ----------------------------------------------------------------

// "Register map": every watchpoint register resets to 0; PASS 0 has ZERO = 1; the
// chain latch is cleared by system reset.
void WpUnitModel::reset() {
  addr_value_ = addr_mask_ = data_value_ = data_mask_ = 0;
  ctrl_value_ = ctrl_mask_ = 0;
  count_ = 0;
  zero_ = true;
  chain_ = false;
}

// "Watchpoint rule": a bit matches when it equals the value bit or its mask bit is 1.
bool WpUnitModel::field_rule(uint32_t value, uint32_t mask, uint32_t sampled, int width) {
  for (int i = 0; i < width; ++i) {
    bool v = (value >> i) & 1u;
    bool m = (mask >> i) & 1u;
    bool s = (sampled >> i) & 1u;
    if (!(m || s == v)) return false;
  }
  return true;
}

// "Address modes": unsigned compares of ADDR_W bits with the masked bits cleared on
// both sides; 00 equality (the 1.0 rule), 01 >=, 10 <, 11 !=.
bool WpUnitModel::addr_term(int mode, uint32_t value, uint32_t mask, uint32_t sampled,
                            uint32_t width_mask) {
  uint32_t a = sampled & ~mask & width_mask;
  uint32_t v = value & ~mask & width_mask;
  switch (mode & 3) {
    case reg::kModeEq: return a == v;
    case reg::kModeGe: return a >= v;
    case reg::kModeLt: return a < v;
    default: return a != v;
  }
}

// "Match": ENABLE, !DISABLE, bus_valid, the address term, every bit of D, and every
// bit of {RANGE_in, CHAIN_in, EXTERN pin n, C[4:0]} against control value/mask 7:0.
bool WpUnitModel::match(const WpSample& s, bool disable, bool range_in, bool chain_in) const {
  if (!(ctrl_value_ & reg::kWpcEnable)) return false;
  if (disable || !s.valid) return false;
  if (!addr_term(addr_mode(), addr_value_, addr_mask_, s.addr, wmask(addr_w_))) return false;
  if (!field_rule(data_value_, data_mask_, s.data, data_w_)) return false;
  uint32_t field = (s.ctrl & 0x1Fu) | (uint32_t(s.ext) << 5) | (uint32_t(chain_in) << 6) |
                   (uint32_t(range_in) << 7);
  return field_rule(ctrl_value_ & reg::kWpcMaskBits, ctrl_mask_ & reg::kWpcMaskBits, field, 8);
}

// "Pass counter and fire" and "Chain latch", on the edge that ends the compare.
void WpUnitModel::edge(bool write, int index, uint32_t wdata, bool match, bool halted,
                       bool halt_start, bool dep_fire) {
  const bool fired = fire(match, halted);
  const bool counted = match && !halted;
  // Chain latch: a control-value write or a halt start clears (first priority); the
  // own fire sets; the dependent's fire clears; otherwise held.
  if ((write && index == reg::kCtrlValue) || halt_start) chain_ = false;
  else if (fired) chain_ = true;
  else if (dep_fire) chain_ = false;
  // PASS: a write wins over a decrement; a counted match with ZERO = 0 decrements; with
  // ZERO = 1 the count stays 0.
  if (write && index == reg::kPass) {
    count_ = wdata & reg::kPassBits;
    zero_ = count_ == 0;
  } else if (counted && !zero_) {
    count_ = (count_ - 1u) & reg::kPassBits;
    zero_ = count_ == 0;
  }
  if (!write) return;
  switch (index) {
    case reg::kAddrValue: addr_value_ = wdata & wmask(addr_w_); break;
    case reg::kAddrMask: addr_mask_ = wdata & wmask(addr_w_); break;
    case reg::kDataValue: data_value_ = wdata & wmask(data_w_); break;
    case reg::kDataMask: data_mask_ = wdata & wmask(data_w_); break;
    case reg::kCtrlValue: ctrl_value_ = wdata & reg::kWpcValueBits; break;
    case reg::kCtrlMask: ctrl_mask_ = wdata & reg::kWpcMaskBits; break;
    default: break;  // PASS above; index 7 is not a watchpoint register
  }
}

uint32_t WpUnitModel::read(int index) const {
  switch (index) {
    case reg::kAddrValue: return addr_value_;
    case reg::kAddrMask: return addr_mask_;
    case reg::kDataValue: return data_value_;
    case reg::kDataMask: return data_mask_;
    case reg::kCtrlValue: return ctrl_value_;
    case reg::kCtrlMask: return ctrl_mask_;
    case reg::kPass: return count_;
    default: return 0;
  }
}

// ---- Halt control -------------------------------------------------------------------

void HaltCtrlModel::reset() {
  wp_cause_ = mon_ = 0;
  req_ = ext_ = false;
  brk_ = freeze_ = dbgack_ = intdis_ = irq_ = false;
  trig_ = 0;
}

// "Halt protocol" and "Actions": fires are gated by not-halted; ACTION 11 or 00 with
// MON_EN = 0 sets WPn; 01 or 00 with MON_EN = 1 sets MONn; 10 sets nothing. Every
// fire pulses trig_o. EXT follows the sampled ext_halt_i and loses its clear to it.
// REQ is set while DBGRQ (as after the edge) is 1. An event on the edge of its clear
// wins.
void HaltCtrlModel::next(const HaltInputs& in, uint32_t& wp_cause, uint32_t& mon, bool& req,
                         bool& ext, HaltEdge& e) const {
  const uint32_t wp_bits = (1u << num_wp_) - 1u;
  const bool was_halted = halted();
  const uint32_t fired = was_halted ? 0u : (in.fire & wp_bits);
  uint32_t wp_set = 0, mon_set = 0;
  for (int n = 0; n < num_wp_; ++n) {
    if (!((fired >> n) & 1u)) continue;
    int act = in.action[n] & 3;
    bool halt = act == reg::kActHaltAlways || (act == reg::kActHalt && !in.mon_en);
    bool monitor = act == reg::kActMonitor || (act == reg::kActHalt && in.mon_en);
    if (halt) wp_set |= 1u << n;
    if (monitor) mon_set |= 1u << n;
  }
  wp_cause = (wp_cause_ & ~(in.wp_clr & wp_bits)) | wp_set;
  mon = (mon_ & ~(in.mon_clr & wp_bits)) | mon_set;
  req = ((in.ctrl_d & reg::kCtrlDbgrq) != 0) || (req_ && !in.req_clr);
  ext = in.ext_s1 || (ext_ && !in.ext_clr);
  const bool halted_next = wp_cause != 0 || req || ext;
  e.fired = fired;
  e.hit = wp_set | mon_set;
  e.ext_hit = in.ext_s1 && !was_halted;
  e.capture = e.hit != 0 || e.ext_hit;
  e.halt_start = !was_halted && halted_next;
  e.release = wp_cause == 0 && !req && !ext && mon == 0;
}

HaltEdge HaltCtrlModel::decide(const HaltInputs& in) const {
  uint32_t wp_cause, mon;
  bool req, ext;
  HaltEdge e;
  next(in, wp_cause, mon, req, ext, e);
  return e;
}

HaltEdge HaltCtrlModel::step(const HaltInputs& in) {
  HaltEdge e;
  next(in, wp_cause_, mon_, req_, ext_, e);
  const bool h = halted();
  brk_ = h;
  freeze_ = h || mon_ != 0;
  irq_ = mon_ != 0;
  dbgack_ = h || (in.ctrl_d & reg::kCtrlDbgack) != 0;
  intdis_ = h || (in.ctrl_d & reg::kCtrlIntdis) != 0;
  trig_ = e.fired;
  return e;
}

// ---- System model -------------------------------------------------------------------

Model::Model(const ModelConfig& config) : config_(config), halt_(config.num_wp) {
  for (WpUnitModel& w : wp_) w = WpUnitModel(config.addr_w, config.data_w);
  reset();
}

uint32_t Model::width_mask(int width) const {
  return width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1u);
}

uint32_t Model::wp_bits_mask() const { return width_mask(config_.num_wp); }

// "Clocks and resets": every system flop that holds control or a software-visible
// value is reset; watchpoints come out disabled. "Register map": every register
// resets to 0. The sample stage's valid and ext_halt reset to 0 (its data flops do
// not matter until loaded).
void Model::reset() {
  ctrl_ = 0;
  status_sticky_ = 0;
  halt_.reset();
  last_edge_ = HaltEdge{};
  last_matches_ = 0;
  cap_valid_ = cap_ext_ = false;
  cap_ctrl_ = cap_extern_ = cap_hits_ = cap_addr_ = cap_data_ = 0;
  h2c_full_ = false;
  h2c_data_ = 0;
  c2h_full_ = false;
  c2h_data_ = 0;
  c2h_ready_ = false;
  h2c_overflow_ = c2h_empty_read_ = false;
  aux_addr_ = 0;
  for (WpUnitModel& w : wp_) w.reset();
  s1_ = {};
  s1_ext_halt_ = false;
}

WpSample Model::sample_for(int n) const {
  return WpSample{s1_.valid, s1_.addr, s1_.data, s1_.ctrl, ((s1_.ext >> n) & 1u) != 0};
}

// RANGE_in(n) is match_(n+1) of the same cycle and CHAIN_in(n) the chain latch of
// watchpoint n+1; both 0 for the highest watchpoint. The match ripples down.
void Model::compute_matches(uint32_t& match) const {
  match = 0;
  const bool disable = (ctrl_ & reg::kCtrlDisable) != 0;
  for (int n = config_.num_wp - 1; n >= 0; --n) {
    bool top = n + 1 >= config_.num_wp;
    bool range_in = !top && ((match >> (n + 1)) & 1u);
    bool chain_in = !top && wp_[n + 1].chain();
    if (wp_[n].match(sample_for(n), disable, range_in, chain_in)) match |= 1u << n;
  }
}

uint32_t Model::matches() const {
  uint32_t m;
  compute_matches(m);
  return m;
}

uint32_t Model::fires() const {
  uint32_t m = matches(), f = 0;
  for (int n = 0; n < config_.num_wp; ++n)
    if (wp_[n].fire((m >> n) & 1u, halt_.halted())) f |= 1u << n;
  return f;
}

bool Model::halt_due() const {
  if (halt_.halted()) return false;
  if (s1_ext_halt_) return true;
  uint32_t f = fires();
  const bool mon_en = (ctrl_ & reg::kCtrlMonEn) != 0;
  for (int n = 0; n < config_.num_wp; ++n) {
    if (!((f >> n) & 1u)) continue;
    int act = wp_[n].action();
    if (act == reg::kActHaltAlways || (act == reg::kActHalt && !mon_en)) return true;
  }
  return false;
}

// "Auxiliary register port": valid = access & address = AUX_DATA; write and write data
// carry every arbitrated access, whatever its address, and are 0 between accesses; the
// address is the INDEX flop.
AuxStrobe Model::aux_strobe(const HostAccess& access) const {
  AuxStrobe s{};
  s.valid = access.valid && (access.addr & 0x1Fu) == reg::kAuxData;
  s.write = access.valid && access.write;
  s.addr = aux_index();
  s.wdata = access.valid ? access.wdata : 0u;
  return s;
}

// "Register map": the read of each address, as the registers stand now.
uint32_t Model::peek(uint32_t addr) const {
  addr &= 0x1Fu;
  switch (addr) {
    case reg::kCtrl: return ctrl_ & reg::kCtrlWritable;  // SBZ reads 0
    case reg::kStatus:
      return (halt_.dbgack() ? reg::kStatDbgack : 0u) | ((ctrl_ & reg::kCtrlDbgrq) ? reg::kStatDbgrq : 0u) |
             (!halt_.intdis() ? reg::kStatIfen : 0u) | (halt_.brk() ? reg::kStatHalted : 0u) |
             status_sticky_;
    case reg::kCause:
      return (halt_.wp_cause() << reg::kCauseWpLsb) | (halt_.req() ? 1u << reg::kCauseReqBit : 0u) |
             (halt_.ext() ? 1u << reg::kCauseExtBit : 0u) | (halt_.mon() << reg::kCauseMonLsb);
    case reg::kHitCtrl:
      return (cap_ctrl_ << reg::kHitCtrlLsb) | (cap_extern_ << reg::kHitExternLsb) |
             (cap_hits_ << reg::kHitWpLsb) | (cap_ext_ ? 1u << reg::kHitExtBit : 0u) |
             (cap_valid_ ? 1u << reg::kHitValidBit : 0u);
    case reg::kMboxCtrl:
      return (h2c_full_ ? reg::kMbH2cFull : 0u) | (c2h_full_ ? reg::kMbC2hFull : 0u) |
             (h2c_overflow_ ? reg::kMbH2cOverflow : 0u) | (c2h_empty_read_ ? reg::kMbC2hEmptyRead : 0u);
    case reg::kMboxData: return c2h_full_ ? c2h_data_ : 0u;  // 0 while C2H_FULL is clear
    case reg::kHitAddr: return cap_addr_;
    case reg::kHitData: return cap_data_;
    case reg::kAuxAddr: return aux_addr_;
    case reg::kAuxData: return aux_rdata ? aux_rdata(aux_index()) : companion_.rdata(aux_index());
    case reg::kIdent:
      return reg::kIdentVersion | (uint32_t(config_.num_wp) << reg::kIdentNumWpLsb) |
             (config_.ext_bscan ? 1u << reg::kIdentExtBscanBit : 0u);
    default: break;
  }
  if (addr >= reg::kWpBase) {
    int n = int((addr - reg::kWpBase) / 8u);
    int index = int(addr & 7u);
    if (n < config_.num_wp && index < reg::kWpRegs) return wp_[n].read(index);
  }
  return 0;  // reserved
}

uint32_t Model::step(const HostAccess& access, const BusPins& pins, const ChipPins& chip,
                     const ErrorEvents& events) {
  const uint32_t addr = access.addr & 0x1Fu;
  const bool wr = access.valid && access.write;
  const bool rd = access.valid && !access.write;
  const uint32_t wdata = access.wdata;

  // Read data: the register as it stood before the edge (AUX_DATA: aux_rdata_i before
  // the edge, from the companion's flops).
  const uint32_t rdata = rd ? peek(addr) : 0u;

  // Matches and fires of the cycle now in the sample stage, against the registers as
  // they stand (after the previous edge), DISABLE and MON_EN as they stand.
  uint32_t match;
  compute_matches(match);
  const bool was_halted = halt_.halted();
  uint32_t fire = 0;
  for (int n = 0; n < config_.num_wp; ++n)
    if (wp_[n].fire((match >> n) & 1u, was_halted)) fire |= 1u << n;

  // Debug control as after this edge.
  uint32_t ctrl_next = ctrl_;
  if (wr && addr == reg::kCtrl) ctrl_next = wdata & reg::kCtrlWritable;

  // W1C strobes of this edge.
  HaltInputs hin;
  hin.fire = fire;
  for (int n = 0; n < config_.num_wp; ++n) hin.action[n] = wp_[n].action();
  hin.ext_s1 = s1_ext_halt_;
  hin.mon_en = (ctrl_ & reg::kCtrlMonEn) != 0;
  hin.ctrl_d = ctrl_next;
  uint32_t sticky_clr = 0;
  bool ovf_clr = false, er_clr = false;
  if (wr && addr == reg::kCause) {
    hin.wp_clr = (wdata >> reg::kCauseWpLsb) & wp_bits_mask();
    hin.req_clr = (wdata >> reg::kCauseReqBit) & 1u;
    hin.ext_clr = (wdata >> reg::kCauseExtBit) & 1u;
    hin.mon_clr = (wdata >> reg::kCauseMonLsb) & wp_bits_mask();
  }
  if (wr && addr == reg::kStatus) sticky_clr = wdata & 0xF0u;
  if (wr && addr == reg::kMboxCtrl) {
    ovf_clr = (wdata & reg::kMbH2cOverflow) != 0;
    er_clr = (wdata & reg::kMbC2hEmptyRead) != 0;
  }

  // "Halt protocol".
  const HaltEdge e = halt_.step(hin);
  last_edge_ = e;
  last_matches_ = match;

  // "Hit capture": the first capture event that finds VALID = 0 loads the sampled
  // cycle's pins, the WP field and the EXT bit; VALID clears on the edge after which no
  // cause or MON bit is set. The other capture fields keep their values.
  if (e.capture && !cap_valid_) {
    cap_valid_ = true;
    cap_ctrl_ = s1_.ctrl & 0x1Fu;
    cap_extern_ = s1_.ext & wp_bits_mask();
    cap_hits_ = e.hit;
    cap_ext_ = e.ext_hit;
    cap_addr_ = s1_.addr;
    cap_data_ = s1_.data;
  } else if (e.release) {
    cap_valid_ = false;
  }

  // Sticky status bits 7:4; event wins over the clear.
  uint32_t status_events = (events.jtag_len ? reg::kStatJtagLen : 0u) |
                           (events.jtag_overrun ? reg::kStatJtagOverrun : 0u) |
                           (events.spi_frame ? reg::kStatSpiFrame : 0u) |
                           (events.spi_busy ? reg::kStatSpiBusy : 0u);
  status_sticky_ = (status_sticky_ & ~sticky_clr) | status_events;

  // Mailbox. Host write: taken only when H2C_FULL is clear before the edge, else
  // dropped with H2C_OVERFLOW. The chip takes the word on an edge with valid and ready.
  // Host read: pops the chip word and clears C2H_FULL, or reads 0 with C2H_EMPTY_READ.
  // A chip word is taken on an edge with c2h_valid and c2h_ready, a flop: 0 in reset,
  // then NOT C2H_FULL as after each edge.
  const bool push = wr && addr == reg::kMboxData;
  const bool pop = rd && addr == reg::kMboxData;
  bool ovf_event = false, er_event = false;
  bool h2c_full_next = h2c_full_;
  uint32_t h2c_data_next = h2c_data_;
  if (push) {
    if (!h2c_full_) {
      h2c_full_next = true;
      h2c_data_next = wdata;
    } else {
      ovf_event = true;
    }
  }
  if (h2c_full_ && chip.h2c_ready) h2c_full_next = false;  // exclusive with a taken push
  bool c2h_full_next = c2h_full_;
  uint32_t c2h_data_next = c2h_data_;
  if (pop) {
    if (c2h_full_) c2h_full_next = false;
    else er_event = true;
  }
  if (c2h_ready_ && chip.c2h_valid) {  // exclusive with a pop that finds C2H_FULL
    c2h_full_next = true;
    c2h_data_next = chip.c2h_data;
  }
  h2c_overflow_ = (h2c_overflow_ && !ovf_clr) || ovf_event;
  c2h_empty_read_ = (c2h_empty_read_ && !er_clr) || er_event;
  h2c_full_ = h2c_full_next;
  h2c_data_ = h2c_data_next;
  c2h_full_ = c2h_full_next;
  c2h_data_ = c2h_data_next;
  c2h_ready_ = !c2h_full_next;

  // Auxiliary port: the companion sees the access on this edge, with the old INDEX;
  // AUTOINC steps INDEX after it. AUX_ADDR keeps bits 31 and 7:0.
  if (access.valid && addr == reg::kAuxData) {
    companion_.access(access.write, aux_index(), wdata);
    if (aux_addr_ & reg::kAuxAutoinc)
      aux_addr_ = (aux_addr_ & ~reg::kAuxIndexBits) | ((aux_addr_ + 1u) & reg::kAuxIndexBits);
  }
  if (wr && addr == reg::kAuxAddr) aux_addr_ = wdata & (reg::kAuxAutoinc | reg::kAuxIndexBits);

  // Watchpoint units: the write landing on this edge (indices 0 to 6 of implemented
  // watchpoints), the counted match, the halt start and the dependent's fire.
  int wr_wp = -1, wr_index = -1;
  if (wr && addr >= reg::kWpBase && (addr & 7u) < uint32_t(reg::kWpRegs)) {
    int n = int((addr - reg::kWpBase) / 8u);
    if (n < config_.num_wp) {
      wr_wp = n;
      wr_index = int(addr & 7u);
    }
  }
  for (int n = 0; n < config_.num_wp; ++n) {
    bool dep_fire = n >= 1 && ((fire >> (n - 1)) & 1u);
    wp_[n].edge(wr_wp == n, wr_index, wdata, (match >> n) & 1u, was_halted, e.halt_start, dep_fire);
  }

  // Commit control.
  ctrl_ = ctrl_next;

  // Bus sample stage: the cycle before this edge is sampled at this edge, with
  // ext_halt_i.
  s1_.valid = pins.valid;
  s1_.addr = pins.addr & width_mask(config_.addr_w);
  s1_.data = pins.data & width_mask(config_.data_w);
  s1_.ctrl = pins.ctrl & 0x1Fu;
  s1_.ext = pins.ext & wp_bits_mask();
  s1_ext_halt_ = pins.ext_halt;

  return rdata;
}

ModelOutputs Model::outputs() const {
  ModelOutputs o{};
  o.brk = halt_.brk();
  o.freeze = halt_.freeze();
  o.dbgack = halt_.dbgack();
  o.intdis = halt_.intdis();
  o.monitor_irq = halt_.monitor_irq();
  o.h2c_valid = h2c_full_;
  o.h2c_data = h2c_data_;
  o.c2h_ready = c2h_ready_;
  o.trig = halt_.trig();
  o.aux_addr = aux_index();
  return o;
}

}  // namespace iw
