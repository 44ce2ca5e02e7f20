// Reference model of the imp-watch system domain: register file, watchpoint rule,
// halt protocol, hit capture and mailbox. Written from the specification
// (doc/spec.rst: "Register map", "Watchpoint rule", "System pipeline and break
// latency", "Halt protocol", "Units and their interfaces"), not from the RTL.
// One call of step() is one rising clk_i edge with rst_ni high.
#pragma once

#include <cstdint>

namespace iw {

struct ModelConfig {
  int num_wp = 2;
  int addr_w = 32;
  int data_w = 32;
};

// Bus pins as driven before an edge.
struct BusPins {
  bool valid;
  uint32_t addr, data, ctrl, ext;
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
constexpr uint32_t kIdent = 0x1F;
constexpr uint32_t kWpBase = 0x08;  // watchpoint n register i at kWpBase + 8n + i
constexpr uint32_t wp(int n, int index) { return kWpBase + 8u * uint32_t(n) + uint32_t(index); }

// Watchpoint register index.
constexpr int kAddrValue = 0, kAddrMask = 1, kDataValue = 2, kDataMask = 3, kCtrlValue = 4,
              kCtrlMask = 5;

// Debug control bits.
constexpr uint32_t kCtrlDbgack = 1u << 0, kCtrlDbgrq = 1u << 1, kCtrlIntdis = 1u << 2,
                   kCtrlSbz = 1u << 3, kCtrlMonEn = 1u << 4, kCtrlDisable = 1u << 5;
constexpr uint32_t kCtrlWritable = kCtrlDbgack | kCtrlDbgrq | kCtrlIntdis | kCtrlMonEn | kCtrlDisable;

// Debug status bits.
constexpr uint32_t kStatDbgack = 1u << 0, kStatDbgrq = 1u << 1, kStatIfen = 1u << 2,
                   kStatHalted = 1u << 3, kStatJtagLen = 1u << 4, kStatJtagOverrun = 1u << 5,
                   kStatSpiFrame = 1u << 6, kStatSpiBusy = 1u << 7;

// Halt cause bits.
constexpr int kCauseWpLsb = 0, kCauseReqBit = 3, kCauseMonLsb = 8;

// Hit capture control fields.
constexpr int kHitCtrlLsb = 0, kHitExternLsb = 8, kHitWpLsb = 16, kHitValidBit = 31;

// Mailbox control bits.
constexpr uint32_t kMbH2cFull = 1u << 0, kMbC2hFull = 1u << 1, kMbH2cOverflow = 1u << 2,
                   kMbC2hEmptyRead = 1u << 3;

// Watchpoint control value / mask bits.
constexpr uint32_t kWpcEnable = 1u << 8, kWpcRange = 1u << 7, kWpcChain = 1u << 6,
                   kWpcExtern = 1u << 5, kWpcCmpMask = 0x3Fu;

constexpr uint32_t kIdentVersion = 0x01;
constexpr int kIdentNumWpLsb = 8;
}  // namespace reg

class Model {
 public:
  explicit Model(const ModelConfig& config);

  // rst_ni asserted: every register and the sample stage to reset values.
  void reset();

  // One rising clk_i edge. `access` is performed on this edge; its read data, as the
  // register stood before the edge, is returned (0 for a write or no access). `pins`
  // is what the bus drove before this edge (sampled at this edge). The hit decided on
  // this edge is that of the cycle sampled at the previous edge against the registers
  // as they stood after the previous edge.
  uint32_t step(const HostAccess& access, const BusPins& pins, const ChipPins& chip,
                const ErrorEvents& events);

  ModelOutputs outputs() const;        // as after the last edge
  uint32_t peek(uint32_t addr) const;  // a read now, without side effects

  // Per-field watchpoint rule: every bit below `width` of `sampled` equals the value
  // bit or has its mask bit set.
  static bool wp_rule(uint32_t value, uint32_t mask, uint32_t sampled, int width);

  // Hit of watchpoint wp for the cycle now in the sample stage, against the registers
  // as they stand now.
  bool hit(int wp) const;

  // Convenience views of the state as after the last edge.
  bool halted() const { return wp_cause_ != 0 || req_cause_; }
  uint32_t cause() const { return peek(reg::kCause); }
  const ModelConfig& config() const { return config_; }
  bool sample_valid() const { return s1_valid_; }

 private:
  struct Watchpoint {
    uint32_t addr_value, addr_mask, data_value, data_mask;
    uint32_t ctrl_value;  // bits 8 (ENABLE) and 5:0 stored
    uint32_t ctrl_mask;   // bits 5:0 stored
  };

  uint32_t width_mask(int width) const;
  uint32_t wp_bits_mask() const;  // one bit per implemented watchpoint
  uint32_t read_wp(int n, int index) const;
  void write_wp(int n, int index, uint32_t wdata);

  ModelConfig config_;

  // Debug control, bits 0, 1, 2, 4, 5.
  uint32_t ctrl_ = 0;
  // Sticky status bits, kept in their register positions 7:4.
  uint32_t status_sticky_ = 0;
  // Halt cause.
  uint32_t wp_cause_ = 0;  // bit n = WPn
  bool req_cause_ = false;
  uint32_t mon_ = 0;  // bit n = MONn
  // Hit capture.
  bool cap_valid_ = false;
  uint32_t cap_ctrl_ = 0, cap_extern_ = 0, cap_hits_ = 0, cap_addr_ = 0, cap_data_ = 0;
  // Mailbox.
  bool h2c_full_ = false;
  uint32_t h2c_data_ = 0;
  bool c2h_full_ = false;
  uint32_t c2h_data_ = 0;
  bool h2c_overflow_ = false, c2h_empty_read_ = false;
  // Watchpoints (room for the map's three).
  Watchpoint wp_[3] = {};
  // Bus sample stage.
  bool s1_valid_ = false;
  uint32_t s1_addr_ = 0, s1_data_ = 0, s1_ctrl_ = 0, s1_extern_ = 0;
  // Output flops.
  ModelOutputs out_ = {};
};

}  // namespace iw
