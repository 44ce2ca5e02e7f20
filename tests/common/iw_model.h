// Reference model of the imp-watch system domain: register file, watchpoint rule
// (address modes, RANGE and CHAIN coupling, pass counter, actions), halt protocol
// (with ext_halt_i), hit capture, mailbox and the auxiliary register port with a
// stand-in companion. Written from the specification (doc/spec.rst: "Register map",
// "Watchpoint rule", "System pipeline and break latency", "Halt protocol",
// "Auxiliary register port", "Units and their interfaces"), not from the RTL.
// One call of Model::step() is one rising clk_i edge with rst_ni high. The
// watchpoint unit and the halt control are also modelled on their own
// (WpUnitModel, HaltCtrlModel), for the unit tests; Model is built from them.
#pragma once

#include <cstdint>
#include <functional>

namespace iw {

struct ModelConfig {
  int num_wp = 2;
  int addr_w = 32;
  int data_w = 32;
  bool ext_bscan = false;
};

// Bus pins as driven before an edge; ext_halt_i is sampled with the bus.
struct BusPins {
  bool valid;
  uint32_t addr, data, ctrl, ext;
  bool ext_halt = false;
};

// Chip side of the mailbox, as driven before an edge.
struct ChipPins {
  bool h2c_ready;
  bool c2h_valid;
  uint32_t c2h_data;
};

// The register access performed on an edge (the arbitrated host access).
struct HostAccess {
  bool valid;
  bool write;
  uint32_t addr;
  uint32_t wdata;
};

// One-clock event pulses into the sticky status bits, present before an edge.
struct ErrorEvents {
  bool jtag_len, jtag_overrun, spi_frame, spi_busy;
};

struct ModelOutputs {
  bool brk, freeze, dbgack, intdis, monitor_irq, h2c_valid;
  uint32_t h2c_data;
  bool c2h_ready;
  uint32_t trig;      // trig_o, bit n for watchpoint n
  uint32_t aux_addr;  // aux_addr_o, the AUX_ADDR INDEX flop
};

// The auxiliary port's pins for an arbitrated access (decodes, not flops): valid for
// AUX_DATA; write and write data of every access, 0 between accesses; INDEX.
struct AuxStrobe {
  bool valid, write;
  uint32_t addr, wdata;
};

// Register addresses and bit positions, from the specification's register map.
namespace reg {
constexpr uint32_t kCtrl = 0x00;
constexpr uint32_t kStatus = 0x01;
constexpr uint32_t kCause = 0x02;
constexpr uint32_t kHitCtrl = 0x03;
constexpr uint32_t kMboxCtrl = 0x04;
constexpr uint32_t kMboxData = 0x05;
constexpr uint32_t kHitAddr = 0x06;
constexpr uint32_t kHitData = 0x07;
constexpr uint32_t kAuxAddr = 0x0F;
constexpr uint32_t kAuxData = 0x17;
constexpr uint32_t kIdent = 0x1F;
constexpr uint32_t kWpBase = 0x08;  // watchpoint n register i at kWpBase + 8n + i, i < 7
constexpr uint32_t wp(int n, int index) { return kWpBase + 8u * uint32_t(n) + uint32_t(index); }

// Watchpoint register index.
constexpr int kAddrValue = 0, kAddrMask = 1, kDataValue = 2, kDataMask = 3, kCtrlValue = 4,
              kCtrlMask = 5, kPass = 6, kWpRegs = 7;

// Debug control bits.
constexpr uint32_t kCtrlDbgack = 1u << 0, kCtrlDbgrq = 1u << 1, kCtrlIntdis = 1u << 2,
                   kCtrlSbz = 1u << 3, kCtrlMonEn = 1u << 4, kCtrlDisable = 1u << 5;
constexpr uint32_t kCtrlWritable = kCtrlDbgack | kCtrlDbgrq | kCtrlIntdis | kCtrlMonEn | kCtrlDisable;

// Debug status bits.
constexpr uint32_t kStatDbgack = 1u << 0, kStatDbgrq = 1u << 1, kStatIfen = 1u << 2,
                   kStatHalted = 1u << 3, kStatJtagLen = 1u << 4, kStatJtagOverrun = 1u << 5,
                   kStatSpiFrame = 1u << 6, kStatSpiBusy = 1u << 7;

// Halt cause bits.
constexpr int kCauseWpLsb = 0, kCauseReqBit = 3, kCauseExtBit = 4, kCauseMonLsb = 8;

// Hit capture control fields.
constexpr int kHitCtrlLsb = 0, kHitExternLsb = 8, kHitWpLsb = 16, kHitExtBit = 19, kHitValidBit = 31;

// Mailbox control bits.
constexpr uint32_t kMbH2cFull = 1u << 0, kMbC2hFull = 1u << 1, kMbH2cOverflow = 1u << 2,
                   kMbC2hEmptyRead = 1u << 3;

// Watchpoint control value / mask bits. kWpcCmpMask: the bits compared with the bus
// ({EXTERN pin, C[4:0]}); RANGE and CHAIN are compared with the neighbour.
constexpr uint32_t kWpcEnable = 1u << 8, kWpcRange = 1u << 7, kWpcChain = 1u << 6,
                   kWpcExtern = 1u << 5, kWpcCmpMask = 0x3Fu, kWpcCoupleMask = 0xC0u;
constexpr int kWpcAddrModeLsb = 9, kWpcActionLsb = 11;
constexpr uint32_t kWpcValueBits = 0x1FFFu;  // control value bits 12:0 stored
constexpr uint32_t kWpcMaskBits = 0xFFu;     // control mask bits 7:0 stored
constexpr uint32_t kPassBits = 0xFFFFu;
enum AddrMode { kModeEq = 0, kModeGe = 1, kModeLt = 2, kModeNe = 3 };
enum Action { kActHalt = 0, kActMonitor = 1, kActTrigger = 2, kActHaltAlways = 3 };
constexpr uint32_t addr_mode(uint32_t m) { return m << kWpcAddrModeLsb; }
constexpr uint32_t action(uint32_t a) { return a << kWpcActionLsb; }

// AUX_ADDR fields.
constexpr uint32_t kAuxIndexBits = 0xFFu, kAuxAutoinc = 1u << 31;

constexpr uint32_t kIdentVersion = 0x02;
constexpr int kIdentNumWpLsb = 8, kIdentExtBscanBit = 16;
}  // namespace reg

// Stand-in companion on the auxiliary port, answering from its own flops: indices
// 0x00 to 0xEF are plain registers (a write stores, a read returns the stored word);
// indices 0xF0 to 0xFF are sixteen streams whose read returns the head word and pops
// it on the access edge (a write there sets the stream's position). aux_rdata_i is
// a function of these flops and aux_addr_o only. System reset does not touch it: it
// is outside the block.
class AuxCompanion {
 public:
  AuxCompanion() { clear(); }
  void clear() {
    for (uint32_t& r : regs_) r = 0;
    for (uint32_t& p : pos_) p = 0;
    pops_ = writes_ = 0;
  }
  static constexpr uint32_t kStreamBase = 0xF0;
  static bool is_stream(uint32_t index) { return (index & 0xFFu) >= kStreamBase; }
  static uint32_t stream_word(uint32_t stream, uint32_t pos) {
    uint32_t x = (stream + 1u) * 0x9E3779B9u ^ (pos * 0x85EBCA6Bu + 0x27D4EB2Fu);
    x ^= x >> 15;
    x *= 0x2C1B3C6Du;
    x ^= x >> 12;
    return x;
  }
  uint32_t rdata(uint32_t index) const {
    index &= 0xFFu;
    if (is_stream(index)) return stream_word(index - kStreamBase, pos_[index - kStreamBase]);
    return regs_[index];
  }
  // The access edge: aux_valid_o was high before it.
  void access(bool write, uint32_t index, uint32_t wdata) {
    index &= 0xFFu;
    if (is_stream(index)) {
      if (write) pos_[index - kStreamBase] = wdata;
      else ++pos_[index - kStreamBase], ++pops_;
    } else if (write) {
      regs_[index] = wdata;
    }
    if (write) ++writes_;
  }
  uint64_t pops() const { return pops_; }
  uint64_t writes() const { return writes_; }

 private:
  uint32_t regs_[256];
  uint32_t pos_[16];
  uint64_t pops_ = 0, writes_ = 0;
};

// The sampled bus cycle, as one watchpoint sees it.
struct WpSample {
  bool valid;
  uint32_t addr, data, ctrl;  // ctrl: C[4:0]
  bool ext;                   // this watchpoint's EXTERN pin
};

// One watchpoint unit: value/mask registers, ADDR_MODE, ACTION, PASS count with its
// ZERO flop, and the chain latch ("Watchpoint rule", "Pass counter and fire", "Chain
// latch", and iw_wp_unit in "Units and their interfaces").
class WpUnitModel {
 public:
  WpUnitModel(int addr_w = 32, int data_w = 32) : addr_w_(addr_w), data_w_(data_w) { reset(); }
  void reset();

  // Per-field rule: every bit below `width` of `sampled` equals the value bit or has
  // its mask bit set.
  static bool field_rule(uint32_t value, uint32_t mask, uint32_t sampled, int width);
  // The address term of `mode` with masked bits cleared on both sides.
  static bool addr_term(int mode, uint32_t value, uint32_t mask, uint32_t sampled, uint32_t width_mask);

  // match_n for a sampled cycle, against the registers as they stand.
  bool match(const WpSample& s, bool disable, bool range_in, bool chain_in) const;
  // fire_n = match_n & !halted & ZERO_n.
  bool fire(bool match, bool halted) const { return match && !halted && zero_; }

  // One rising edge: the register write landing on it (index < 7), the match of the
  // cycle whose compare this edge ends, the halted flop before the edge, a halt start
  // on this edge and the dependent watchpoint's fire on this edge.
  void edge(bool write, int index, uint32_t wdata, bool match, bool halted, bool halt_start,
            bool dep_fire);

  uint32_t read(int index) const;  // indices 0 to 6; zero-extended
  bool chain() const { return chain_; }
  bool zero() const { return zero_; }
  uint32_t pass() const { return count_; }
  int action() const { return int((ctrl_value_ >> reg::kWpcActionLsb) & 3u); }
  int addr_mode() const { return int((ctrl_value_ >> reg::kWpcAddrModeLsb) & 3u); }
  bool enabled() const { return (ctrl_value_ & reg::kWpcEnable) != 0; }

 private:
  uint32_t wmask(int width) const { return width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1u); }
  int addr_w_, data_w_;
  uint32_t addr_value_ = 0, addr_mask_ = 0, data_value_ = 0, data_mask_ = 0;
  uint32_t ctrl_value_ = 0;  // bits 12:0
  uint32_t ctrl_mask_ = 0;   // bits 7:0
  uint32_t count_ = 0;
  bool zero_ = true;
  bool chain_ = false;
};

// The halt control (iw_halt_ctrl in "Units and their interfaces"; "Halt protocol").
struct HaltInputs {
  uint32_t fire = 0;       // wp_fire_s1_i
  int action[3] = {0, 0, 0};
  bool ext_s1 = false;     // bs_ext_halt_s1_i
  bool mon_en = false;     // dr_ctrl_q_i MON_EN (as before the edge)
  uint32_t ctrl_d = 0;     // dr_ctrl_d_i (DBGRQ, DBGACK, INTDIS as after the edge)
  uint32_t wp_clr = 0, mon_clr = 0;
  bool req_clr = false, ext_clr = false;
};
struct HaltEdge {  // the combinational outputs about an edge
  bool halt_start, capture, release;
  uint32_t hit;  // fires recorded as WPn or MONn
  bool ext_hit;  // EXT capture event
  uint32_t fired;  // fires not gated by halted (what pulses trig_o)
};
class HaltCtrlModel {
 public:
  explicit HaltCtrlModel(int num_wp = 2) : num_wp_(num_wp) { reset(); }
  void reset();
  // The edge's combinational decisions, from the state before it.
  HaltEdge decide(const HaltInputs& in) const;
  // One rising edge.
  HaltEdge step(const HaltInputs& in);

  bool halted() const { return wp_cause_ != 0 || req_ || ext_; }
  uint32_t wp_cause() const { return wp_cause_; }
  uint32_t mon() const { return mon_; }
  bool req() const { return req_; }
  bool ext() const { return ext_; }
  // Flop outputs as after the last edge.
  bool brk() const { return brk_; }
  bool freeze() const { return freeze_; }
  bool dbgack() const { return dbgack_; }
  bool intdis() const { return intdis_; }
  bool monitor_irq() const { return irq_; }
  uint32_t trig() const { return trig_; }

 private:
  void next(const HaltInputs& in, uint32_t& wp_cause, uint32_t& mon, bool& req, bool& ext,
            HaltEdge& e) const;
  int num_wp_;
  uint32_t wp_cause_ = 0, mon_ = 0;
  bool req_ = false, ext_ = false;
  bool brk_ = false, freeze_ = false, dbgack_ = false, intdis_ = false, irq_ = false;
  uint32_t trig_ = 0;
};

class Model {
 public:
  explicit Model(const ModelConfig& config);

  // rst_ni asserted: every register and the sample stage to reset values. The
  // companion on the auxiliary port is outside the block and keeps its state.
  void reset();

  // One rising clk_i edge. `access` is performed on this edge; its read data, as the
  // register stood before the edge, is returned (0 for a write or no access; AUX_DATA
  // returns the companion's aux_rdata_i before the edge). `pins` is what the bus drove
  // before this edge (sampled at this edge). The compare ended on this edge is that of
  // the cycle sampled at the previous edge against the registers as they stood after
  // the previous edge.
  uint32_t step(const HostAccess& access, const BusPins& pins, const ChipPins& chip,
                const ErrorEvents& events);

  ModelOutputs outputs() const;        // as after the last edge
  uint32_t peek(uint32_t addr) const;  // a read now, without side effects
  AuxStrobe aux_strobe(const HostAccess& access) const;

  // 1.0 name of the per-field rule.
  static bool wp_rule(uint32_t value, uint32_t mask, uint32_t sampled, int width) {
    return WpUnitModel::field_rule(value, mask, sampled, width);
  }

  // For the cycle now in the sample stage, against the registers as they stand:
  // match_n (the unit's wp_hit_s1_o), and fire_n (with the halted state).
  bool hit(int wp) const { return (matches() >> wp) & 1u; }
  uint32_t matches() const;
  uint32_t fires() const;
  // Fires of the cycle now sampled that halt, or an ext_halt_i sample, while not halted:
  // break_o rises on the next edge.
  bool halt_due() const;

  // Convenience views of the state as after the last edge.
  bool halted() const { return halt_.halted(); }
  uint32_t cause() const { return peek(reg::kCause); }
  const ModelConfig& config() const { return config_; }
  bool sample_valid() const { return s1_.valid; }
  bool sample_ext_halt() const { return s1_ext_halt_; }
  const WpUnitModel& wpu(int n) const { return wp_[n]; }
  bool chain_latch(int n) const { return n >= 1 && n < config_.num_wp && wp_[n].chain(); }
  uint32_t aux_index() const { return aux_addr_ & reg::kAuxIndexBits; }
  const AuxCompanion& companion() const { return companion_; }
  // A companion of the test's own on the auxiliary port, in place of the stand-in: its
  // aux_rdata_i before an edge for INDEX (no side effect). The stand-in still counts the
  // accesses; only the read data of AUX_DATA comes from here.
  std::function<uint32_t(uint32_t index)> aux_rdata;
  const HaltEdge& last_edge() const { return last_edge_; }
  // match_n of the compare that the last edge ended (registers as before that edge).
  uint32_t last_matches() const { return last_matches_; }

 private:
  uint32_t width_mask(int width) const;
  uint32_t wp_bits_mask() const;  // one bit per implemented watchpoint
  WpSample sample_for(int n) const;
  void compute_matches(uint32_t& match) const;

  ModelConfig config_;

  // Debug control, bits 0, 1, 2, 4, 5.
  uint32_t ctrl_ = 0;
  // Sticky status bits, kept in their register positions 7:4.
  uint32_t status_sticky_ = 0;
  HaltCtrlModel halt_;
  HaltEdge last_edge_ = {};
  uint32_t last_matches_ = 0;
  // Hit capture.
  bool cap_valid_ = false, cap_ext_ = false;
  uint32_t cap_ctrl_ = 0, cap_extern_ = 0, cap_hits_ = 0, cap_addr_ = 0, cap_data_ = 0;
  // Mailbox.
  bool h2c_full_ = false;
  uint32_t h2c_data_ = 0;
  bool c2h_full_ = false;
  uint32_t c2h_data_ = 0;
  bool c2h_ready_ = false;  // mbox_c2h_ready_o, a flop that resets to 0
  bool h2c_overflow_ = false, c2h_empty_read_ = false;
  // Auxiliary port.
  uint32_t aux_addr_ = 0;  // bit 31 AUTOINC, bits 7:0 INDEX
  AuxCompanion companion_;
  // Watchpoints (room for the map's three).
  WpUnitModel wp_[3];
  // Bus sample stage.
  struct {
    bool valid;
    uint32_t addr, data, ctrl, ext;
  } s1_ = {};
  bool s1_ext_halt_ = false;
};

}  // namespace iw
