// Reference model of the imp-watch system domain, written from the specification
// (doc/spec.rst), section by section; see iw_model.h for the interface.
#include "iw_model.h"

namespace iw {

Model::Model(const ModelConfig& config) : config_(config) { reset(); }

uint32_t Model::width_mask(int width) const {
  return width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1u);
}

uint32_t Model::wp_bits_mask() const { return width_mask(config_.num_wp); }

// "Clocks and resets": every system flop that holds control or a software-visible
// value is reset; watchpoints come out disabled. "Register map": every register
// resets to 0. The sample stage's valid resets to 0 (its data flops do not matter
// without valid).
void Model::reset() {
  ctrl_ = 0;
  status_sticky_ = 0;
  wp_cause_ = 0;
  req_cause_ = false;
  mon_ = 0;
  cap_valid_ = false;
  cap_ctrl_ = cap_extern_ = cap_hits_ = cap_addr_ = cap_data_ = 0;
  h2c_full_ = false;
  h2c_data_ = 0;
  c2h_full_ = false;
  c2h_data_ = 0;
  h2c_overflow_ = c2h_empty_read_ = false;
  for (Watchpoint& w : wp_) w = Watchpoint{};
  s1_valid_ = false;
  s1_addr_ = s1_data_ = s1_ctrl_ = s1_extern_ = 0;
  // Outputs as the reset state implies: nothing halted, no MON bit, control 0;
  // mbox_c2h_ready_o is NOT C2H_FULL, and C2H_FULL is clear.
  out_ = ModelOutputs{};
  out_.c2h_ready = true;
}

// "Watchpoint rule": a bit matches when it equals the value bit or its mask bit is 1.
bool Model::wp_rule(uint32_t value, uint32_t mask, uint32_t sampled, int width) {
  for (int i = 0; i < width; ++i) {
    bool v = (value >> i) & 1u;
    bool m = (mask >> i) & 1u;
    bool s = (sampled >> i) & 1u;
    if (!(m || s == v)) return false;
  }
  return true;
}

// "Watchpoint rule": ENABLE = 1, DISABLE = 0, sampled valid = 1, and every bit of A,
// D and {EXTERN pin n, C[4:0]} matches. RANGE and CHAIN never affect a hit.
bool Model::hit(int n) const {
  if (n < 0 || n >= config_.num_wp) return false;
  const Watchpoint& w = wp_[n];
  if (!(w.ctrl_value & reg::kWpcEnable)) return false;
  if (ctrl_ & reg::kCtrlDisable) return false;
  if (!s1_valid_) return false;
  uint32_t ctrl_field = (s1_ctrl_ & 0x1Fu) | (((s1_extern_ >> n) & 1u) << 5);
  return wp_rule(w.addr_value, w.addr_mask, s1_addr_, config_.addr_w) &&
         wp_rule(w.data_value, w.data_mask, s1_data_, config_.data_w) &&
         wp_rule(w.ctrl_value & reg::kWpcCmpMask, w.ctrl_mask & reg::kWpcCmpMask, ctrl_field, 6);
}

// Watchpoint registers, index 0..5; RANGE and CHAIN read 0; 6 and 7 read 0.
uint32_t Model::read_wp(int n, int index) const {
  const Watchpoint& w = wp_[n];
  switch (index) {
    case reg::kAddrValue: return w.addr_value;
    case reg::kAddrMask: return w.addr_mask;
    case reg::kDataValue: return w.data_value;
    case reg::kDataMask: return w.data_mask;
    case reg::kCtrlValue: return w.ctrl_value;
    case reg::kCtrlMask: return w.ctrl_mask;
    default: return 0;
  }
}

void Model::write_wp(int n, int index, uint32_t wdata) {
  Watchpoint& w = wp_[n];
  switch (index) {
    case reg::kAddrValue: w.addr_value = wdata & width_mask(config_.addr_w); break;
    case reg::kAddrMask: w.addr_mask = wdata & width_mask(config_.addr_w); break;
    case reg::kDataValue: w.data_value = wdata & width_mask(config_.data_w); break;
    case reg::kDataMask: w.data_mask = wdata & width_mask(config_.data_w); break;
    case reg::kCtrlValue: w.ctrl_value = wdata & (reg::kWpcEnable | reg::kWpcCmpMask); break;
    case reg::kCtrlMask: w.ctrl_mask = wdata & reg::kWpcCmpMask; break;
    default: break;  // reserved index: write ignored
  }
}

// "Register map": the read of each address, as the registers stand now.
uint32_t Model::peek(uint32_t addr) const {
  addr &= 0x1Fu;
  switch (addr) {
    case reg::kCtrl: return ctrl_ & reg::kCtrlWritable;  // SBZ reads 0
    case reg::kStatus:
      return (out_.dbgack ? reg::kStatDbgack : 0u) | ((ctrl_ & reg::kCtrlDbgrq) ? reg::kStatDbgrq : 0u) |
             (!out_.intdis ? reg::kStatIfen : 0u) | (out_.brk ? reg::kStatHalted : 0u) | status_sticky_;
    case reg::kCause:
      return (wp_cause_ << reg::kCauseWpLsb) | (req_cause_ ? 1u << reg::kCauseReqBit : 0u) |
             (mon_ << reg::kCauseMonLsb);
    case reg::kHitCtrl:
      return (cap_ctrl_ << reg::kHitCtrlLsb) | (cap_extern_ << reg::kHitExternLsb) |
             (cap_hits_ << reg::kHitWpLsb) | (cap_valid_ ? 1u << reg::kHitValidBit : 0u);
    case reg::kMboxCtrl:
      return (h2c_full_ ? reg::kMbH2cFull : 0u) | (c2h_full_ ? reg::kMbC2hFull : 0u) |
             (h2c_overflow_ ? reg::kMbH2cOverflow : 0u) | (c2h_empty_read_ ? reg::kMbC2hEmptyRead : 0u);
    case reg::kMboxData: return c2h_full_ ? c2h_data_ : 0u;  // 0 while C2H_FULL is clear
    case reg::kHitAddr: return cap_addr_;
    case reg::kHitData: return cap_data_;
    case reg::kIdent: return reg::kIdentVersion | (uint32_t(config_.num_wp) << reg::kIdentNumWpLsb);
    default: break;
  }
  if (addr >= reg::kWpBase) {
    int n = int((addr - reg::kWpBase) / 8u);
    int index = int(addr & 7u);
    if (n < config_.num_wp) return read_wp(n, index);
  }
  return 0;  // reserved
}

uint32_t Model::step(const HostAccess& access, const BusPins& pins, const ChipPins& chip,
                     const ErrorEvents& events) {
  const uint32_t addr = access.addr & 0x1Fu;
  const bool wr = access.valid && access.write;
  const bool rd = access.valid && !access.write;
  const uint32_t wdata = access.wdata;

  // Read data: the register as it stood before the edge.
  const uint32_t rdata = rd ? peek(addr) : 0u;

  // Hits of the cycle now in the sample stage, against the registers as they stand
  // (after the previous edge), and the mode (MON_EN) as it stands.
  uint32_t hits = 0;
  for (int n = 0; n < config_.num_wp; ++n)
    if (hit(n)) hits |= 1u << n;
  const bool was_halted = halted();
  const bool mon_en = (ctrl_ & reg::kCtrlMonEn) != 0;

  // Debug control as after this edge.
  uint32_t ctrl_next = ctrl_;
  if (wr && addr == reg::kCtrl) ctrl_next = wdata & reg::kCtrlWritable;

  // W1C strobes of this edge.
  uint32_t wp_clr = 0, mon_clr = 0;
  bool req_clr = false;
  uint32_t sticky_clr = 0;
  bool ovf_clr = false, er_clr = false;
  if (wr && addr == reg::kCause) {
    wp_clr = (wdata >> reg::kCauseWpLsb) & wp_bits_mask();
    req_clr = (wdata >> reg::kCauseReqBit) & 1u;
    mon_clr = (wdata >> reg::kCauseMonLsb) & wp_bits_mask();
  }
  if (wr && addr == reg::kStatus) sticky_clr = wdata & 0xF0u;
  if (wr && addr == reg::kMboxCtrl) {
    ovf_clr = (wdata & reg::kMbH2cOverflow) != 0;
    er_clr = (wdata & reg::kMbC2hEmptyRead) != 0;
  }

  // "Halt protocol": a hit is recorded only when not halted; in halt mode as WPn, in
  // monitor mode as MONn. An event on the same edge wins over the clear.
  const bool recorded = !was_halted && hits != 0;
  const uint32_t wp_set = (recorded && !mon_en) ? hits : 0u;
  const uint32_t mon_set = (recorded && mon_en) ? hits : 0u;
  const uint32_t wp_cause_next = (wp_cause_ & ~wp_clr) | wp_set;
  const uint32_t mon_next = (mon_ & ~mon_clr) | mon_set;
  // REQ is set on the edge DBGRQ (as after the edge) is 1, and stays set while it is.
  const bool req_next = ((ctrl_next & reg::kCtrlDbgrq) != 0) || (req_cause_ && !req_clr);

  // Hit capture: the first recorded event that finds VALID = 0 loads the sampled cycle
  // and the hitting watchpoints; VALID clears on the edge after which no cause or MON
  // bit is set. The other capture fields keep their values.
  const bool capture = (wp_set | mon_set) != 0 && !cap_valid_;
  const bool release = wp_cause_next == 0 && !req_next && mon_next == 0;
  if (capture) {
    cap_valid_ = true;
    cap_ctrl_ = s1_ctrl_ & 0x1Fu;
    cap_extern_ = s1_extern_ & wp_bits_mask();
    cap_hits_ = wp_set | mon_set;
    cap_addr_ = s1_addr_;
    cap_data_ = s1_data_;
  } else if (release) {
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
  // A chip word is taken on an edge with c2h_valid and c2h_ready (= NOT C2H_FULL).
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
  if (!c2h_full_ && chip.c2h_valid) {  // exclusive with a pop that finds C2H_FULL
    c2h_full_next = true;
    c2h_data_next = chip.c2h_data;
  }
  h2c_overflow_ = (h2c_overflow_ && !ovf_clr) || ovf_event;
  c2h_empty_read_ = (c2h_empty_read_ && !er_clr) || er_event;
  h2c_full_ = h2c_full_next;
  h2c_data_ = h2c_data_next;
  c2h_full_ = c2h_full_next;
  c2h_data_ = c2h_data_next;

  // Watchpoint register writes (only implemented watchpoints; others are reserved).
  if (wr && addr >= reg::kWpBase && addr != reg::kIdent) {
    int n = int((addr - reg::kWpBase) / 8u);
    if (n < config_.num_wp) write_wp(n, int(addr & 7u), wdata);
  }

  // Commit the halt state and control.
  ctrl_ = ctrl_next;
  wp_cause_ = wp_cause_next;
  mon_ = mon_next;
  req_cause_ = req_next;

  // Output flops, loaded from the next-state values.
  const bool halted_next = halted();
  out_.brk = halted_next;
  out_.freeze = halted_next || mon_ != 0;
  out_.monitor_irq = mon_ != 0;
  out_.dbgack = halted_next || (ctrl_ & reg::kCtrlDbgack) != 0;
  out_.intdis = halted_next || (ctrl_ & reg::kCtrlIntdis) != 0;
  out_.h2c_valid = h2c_full_;
  out_.h2c_data = h2c_data_;
  out_.c2h_ready = !c2h_full_;

  // Bus sample stage: the cycle before this edge is sampled at this edge.
  s1_valid_ = pins.valid;
  s1_addr_ = pins.addr & width_mask(config_.addr_w);
  s1_data_ = pins.data & width_mask(config_.data_w);
  s1_ctrl_ = pins.ctrl & 0x1Fu;
  s1_extern_ = pins.ext & wp_bits_mask();

  return rdata;
}

ModelOutputs Model::outputs() const { return out_; }

}  // namespace iw
