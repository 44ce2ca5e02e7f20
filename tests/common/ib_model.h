// Reference model of imp_bscan, written from its specification (doc/bscan.rst:
// "Parameters", "Cells", "Pin muxes", "Instructions", "Resets"), not from the RTL: the
// configuration and its cell kinds, the boundary register's shift and update stages,
// the pin muxes per mode, and the standalone TAP's IR, BYPASS, IDCODE and TDO.
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "iw_tap.h"

namespace ib {

// Opcodes of the specification's instruction table.
constexpr uint32_t kIrExtest = 0x0, kIrSample = 0x3, kIrClamp = 0x5, kIrHighz = 0x7,
                   kIrIdcode = 0xE, kIrBypass = 0xF;
constexpr uint32_t kIrCapture = 0x1;
// imp-watch's own opcodes, for the model of its TAP as the host of the chain.
constexpr uint32_t kIrScanN = 0x2, kIrIntest = 0xC;
constexpr uint32_t kSelCapture = 0x8, kChainDebug = 2;
constexpr int kSelLen = 4, kDebugLen = 38;
constexpr uint32_t kWatchIdcode = 0x2A3B4C5Du;
constexpr int kIrLen = 4;
constexpr uint32_t kDefaultIdcode = 0x1B5C0A3Du;

enum CellKind { kInput, kOutput, kOutEn, kBidirData, kBidirCtrl };
const char* kind_name(CellKind kind);

// The parameters of one configuration.
struct Config {
  int num_in = 4, num_out = 4, num_out_en = 1, num_bidir = 2;
  std::vector<int> out_en_map;   // output k -> enable cell g
  std::vector<int> chain_order;  // position p -> cell index
  std::vector<bool> safe;        // position p -> safe value
  uint32_t idcode = kDefaultIdcode;

  int length() const { return num_in + num_out + num_out_en + 2 * num_bidir; }
  CellKind kind(int cell_index) const;
  // The pin (i, k, g or b) a cell index serves within its kind.
  int pin(int cell_index) const;
  int cell_index(CellKind kind, int pin) const;
  int position_of(int cell_index) const;
  bool validate(std::string& why) const;

  // The specification's default configuration ("Default configuration").
  static Config standard();
  // The second configuration the verification plan asks for: NUM_OUT_EN 2 with a
  // non-zero OUT_EN_MAP, another order and other safe values, another IDCODE_VALUE.
  static Config alternate();
  // A configuration from its pin counts and a chain-order formula: position p holds
  // cell index (order_mul * p + order_add) mod L, position p is safe 1 when
  // (5p + 1) mod 3 is 0, output k is on enable cell k mod num_out_en (the formulas of
  // the test wrapper tb_bscan_cfg).
  static Config formula(int num_in, int num_out, int num_out_en, int num_bidir, int order_mul,
                        int order_add);
  // The parameter values as Verilog literals, for the build's -G options.
  std::string chain_order_literal() const;
  std::string safe_literal() const;
  std::string out_en_map_literal() const;
};

// Values driven into the block (bit n = pin n).
struct Inputs {
  uint64_t pad_in = 0, core_out = 0, core_out_en = 0, core_bidir_out = 0, core_bidir_en = 0,
           pad_bidir_in = 0;
};
// Values the block drives.
struct Pins {
  uint64_t core_in = 0, pad_out = 0, pad_out_en = 0, core_bidir_in = 0, pad_bidir_out = 0,
           pad_bidir_en = 0;
  bool operator==(const Pins& o) const {
    return core_in == o.core_in && pad_out == o.pad_out && pad_out_en == o.pad_out_en &&
           core_bidir_in == o.core_bidir_in && pad_bidir_out == o.pad_bidir_out &&
           pad_bidir_en == o.pad_bidir_en;
  }
  bool operator!=(const Pins& o) const { return !(*this == o); }
  std::string str() const;
};

struct Modes {
  bool extest = false, clamp = false, highz = false;
};

// A bidirectional pad fed back to its input buffer: the driven level while enabled,
// the board's level otherwise.
uint64_t pad_feedback(const Pins& pins, uint64_t board, int num_bidir);

// The boundary register: one shift-stage bit and one update-stage bit per position
// (the update bit of an input cell is unused and kept at 0).
class Chain {
 public:
  explicit Chain(const Config& config);
  const Config& config() const { return cfg_; }

  // trst_ni low: shift stage 0, update stage safe.
  void trst();
  // Rising TCK with the register's decodes.
  void capture(const Inputs& in);
  bool shift(bool tdi);  // returns position 0 before the shift
  // Falling TCK.
  void update();
  void load_safe();

  bool capture_value(int position, const Inputs& in) const;
  bool has_update(int position) const { return cfg_.kind(cfg_.chain_order[position]) != kInput; }
  bool shift_bit(int position) const { return shift_[position]; }
  bool update_bit(int position) const { return update_[position]; }
  const std::vector<bool>& shift_stage() const { return shift_; }
  const std::vector<bool>& update_stage() const { return update_; }
  bool tdo() const { return shift_[0]; }
  // The update bit of the cell serving a given pin.
  bool update_of(CellKind kind, int pin) const;

  Pins pins(const Modes& modes, const Inputs& in) const;

 private:
  Config cfg_;
  std::vector<bool> shift_, update_;
  std::vector<int> position_;  // cell index -> position
};

// The TAP that drives the boundary register: imp_bscan's own (kStandalone), or
// imp-watch's with the register on its external port (kWatchExt, EXT_BSCAN = 1) or with
// no port (kWatchNoExt, EXT_BSCAN = 0: the four opcodes are BYPASS, the port's outputs
// are 0). For imp-watch the select register and the one-bit chain are modelled; the
// debug chain's contents are not (tdo_known() is false while it is between TDI and
// TDO).
enum Host { kStandalone, kWatchExt, kWatchNoExt };

// TAP state, IR, mode flops, BYPASS, IDCODE, the boundary register and the TDO retime
// flops.
class Tap {
 public:
  explicit Tap(const Config& config, Host host = kStandalone);
  // trst_ni low (asynchronous).
  void trst();
  // Rising TCK: the decodes of the state before the edge act, then the state moves.
  void rising(bool tms, bool tdi, const Inputs& in);
  // Falling TCK: the falling-edge flops of the state after the rising edge.
  void falling();

  int state() const { return state_; }
  uint32_t ir() const { return ir_; }
  const Modes& modes() const { return modes_; }
  bool tdo() const { return tdo_; }
  bool tdo_oe() const { return tdo_oe_; }
  const Chain& chain() const { return chain_; }
  Pins pins(const Inputs& in) const { return chain_.pins(modes_, in); }
  bool boundary_selected() const {
    return host_ != kWatchNoExt && (ir_ == kIrExtest || ir_ == kIrSample);
  }
  bool debug_chain_selected() const {
    return host_ != kStandalone && ir_ == kIrIntest && select_ == kChainDebug;
  }
  // False while TDO carries the debug chain, whose contents are not modelled.
  bool tdo_known() const { return !debug_chain_selected() || state_ == iw::tap::kShiftIr; }
  uint32_t select() const { return select_; }
  Host host() const { return host_; }

  static Modes decode(uint32_t ir);
  // Length of the register an opcode puts between TDI and TDO (standalone TAP).
  static int dr_length(uint32_t ir, const Config& config);
  // The same for this TAP's host, with the select register as it stands.
  int length_of(uint32_t ir) const;

 private:
  bool selected_bit0() const;

  Config cfg_;
  Host host_;
  Chain chain_;
  int state_;
  uint32_t select_ = 0, sel_shift_ = 0;
  int count_ = 0;
  uint32_t ir_ = kIrIdcode, ir_shift_ = 0;
  Modes modes_;
  bool bypass_ = false;
  uint32_t id_shift_;
  bool tdo_ = false, tdo_oe_ = false;
};

}  // namespace ib
