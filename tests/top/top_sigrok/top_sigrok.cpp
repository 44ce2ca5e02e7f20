// Independent decode of the top-level pins: the worked example over JTAG and a run of
// SPI frames (executed, dropped and refused) are traced from C++ into a VCD file that
// sigrok-cli's jtag and spi decoders decode. The decodes are compared with the bits the
// test sent and with the captures and responses that the specification and the
// reference model give; a missing tool, a decoder error or an unparsed line fails.
#include <fcntl.h>
#include <signal.h>
#include <sys/wait.h>
#include <unistd.h>

#include <cerrno>
#include <chrono>
#include <cstring>
#include <fstream>
#include <sstream>
#include <thread>

#include "../harness/iw_top_harness.h"

namespace {

using namespace iw::reg;
using iwtop::lsb_bits;
using iwtop::record;

// The worked example's write and its read-back (SBZ reads 0), as the specification
// states them.
constexpr uint32_t kCtrlWorked = 0x3F, kCtrlReadback = 0x37;
constexpr uint64_t kSpiBusy = uint64_t(1) << iwtop::kSpiBusyBit;
constexpr uint64_t kSpiError = uint64_t(1) << iwtop::kSpiErrorBit;
constexpr uint64_t kSpiDone = uint64_t(1) << iwtop::kSpiDoneBit;
constexpr uint64_t kJtagReady = uint64_t(1) << 37;
constexpr int kToolTimeoutS = 15;

// Traced pins, in the dump's order, with the names the decoders are given.
enum Pin { kTck, kTms, kTdi, kTdo, kTrst, kSclk, kCsN, kMosi, kMiso, kPins };
const char* const kPinNames[kPins] = {"tck", "tms",  "tdi",  "tdo", "trst",
                                      "sclk", "cs_n", "mosi", "miso"};

// Value-change dump of the pins with a 1 ps timescale, written as the simulation runs.
// Times count from the first sample: with downsampling, sigrok's VCD input fills the
// time before the first time stamp with zeros (CS_n low to the spi decoder). It also
// keeps TMS at every rising TCK edge, for the decoder's state row.
class VcdTrace {
 public:
  bool open(const std::string& path) {
    out_.open(path, std::ios::out | std::ios::trunc);
    if (!out_) return false;
    out_ << "$version imp-watch top-level pins $end\n$timescale 1 ps $end\n";
    out_ << "$scope module imp_watch $end\n";
    for (int p = 0; p < kPins; ++p)
      out_ << "$var wire 1 " << id(p) << " " << kPinNames[p] << " $end\n";
    out_ << "$upscope $end\n$enddefinitions $end\n";
    return true;
  }
  void sample(uint64_t abs_ps, const int (&values)[kPins]) {
    if (!out_.is_open()) return;
    if (!started_) start_ps_ = abs_ps;
    uint64_t now_ps = abs_ps - start_ps_;
    if (!started_) {
      out_ << "#" << now_ps << "\n$dumpvars\n";
      for (int p = 0; p < kPins; ++p) out_ << values[p] << id(p) << "\n";
      out_ << "$end\n";
      std::copy(values, values + kPins, last_);
      started_ = true;
      last_ps_ = now_ps;
      return;
    }
    bool stamped = now_ps == last_ps_;
    for (int p = 0; p < kPins; ++p) {
      if (values[p] == last_[p]) continue;
      if (!stamped) {
        out_ << "#" << now_ps << "\n";
        stamped = true;
        last_ps_ = now_ps;
      }
      out_ << values[p] << id(p) << "\n";
      if (p == kTck && values[p]) tms_at_rise.push_back(values[kTms] != 0);
      last_[p] = values[p];
    }
  }
  // A closing time stamp: sigrok's VCD input emits a time stamp's values only when a
  // later one follows, so the last change (the final CS_n rise) needs one after it.
  bool close(uint64_t abs_ps) {
    uint64_t now_ps = abs_ps - start_ps_;
    if (started_ && now_ps > last_ps_) out_ << "#" << now_ps << "\n";
    out_.flush();
    bool good = out_.good();
    out_.close();
    return good && started_;
  }
  std::vector<bool> tms_at_rise;

 private:
  static char id(int pin) { return char('!' + pin); }
  std::ofstream out_;
  bool started_ = false;
  uint64_t start_ps_ = 0, last_ps_ = 0;
  int last_[kPins] = {};
};

// What the test sent on one JTAG scan and the capture it expects back.
struct ScanExp {
  bool ir;
  std::vector<bool> tdi;  // first shifted first
  std::vector<bool> tdo;
  std::string what;
};
// One SPI frame: the 40 MOSI bits sent and the response expected on MISO.
struct FrameExp {
  uint64_t mosi;
  uint64_t miso;
  std::string what;
};

// The decoder's bit-string form: the right-most character is the first bit shifted.
std::string bitstring(const std::vector<bool>& bits) {
  std::string s(bits.size(), '0');
  for (size_t i = 0; i < bits.size(); ++i)
    if (bits[i]) s[bits.size() - 1 - i] = '1';
  return s;
}
std::string hex(uint64_t value, int digits) {
  char text[32];
  std::snprintf(text, sizeof text, "%0*llX", digits, (unsigned long long)value);
  return text;
}

// The TAP state names the jtag decoder prints, for the IEEE 1149.1 state codes of the
// specification's table.
const char* state_name(int code) {
  static const char* const names[16] = {
      "EXIT2-DR", "EXIT1-DR", "SHIFT-DR",  "PAUSE-DR",      "SELECT-IR-SCAN",  "UPDATE-DR",
      "CAPTURE-DR", "SELECT-DR-SCAN", "EXIT2-IR",  "EXIT1-IR", "SHIFT-IR", "PAUSE-IR",
      "RUN-TEST/IDLE", "UPDATE-IR", "CAPTURE-IR", "TEST-LOGIC-RESET"};
  return names[code & 15];
}

class Bench {
 public:
  Bench(int argc, char** argv) : h(argc, argv, "top_sigrok"), ref_(iw::ModelConfig{}) {
    ref_ = iw::Model(iw::ModelConfig{(int)h.dut()->obs_num_wp_o, 32, 32});
    std::string self = argv[0];
    std::string dir = self.find('/') == std::string::npos ? "." : self.substr(0, self.rfind('/'));
    vcd_path_ = h.args.str("vcd", "top_sigrok.vcd");
    if (vcd_path_.empty() || vcd_path_[0] != '/') vcd_path_ = dir + "/" + vcd_path_;
    tool_ = h.args.str("sigrok", "sigrok-cli");
  }

  int run() {
    if (!trace_.open(vcd_path_)) {
      h.chk.fail("cannot write the pin trace %s: %s", vcd_path_.c_str(), std::strerror(errno));
      return h.finish();
    }
    sample();
    jtag_traffic();
    spi_traffic();
    collision();
    run_cycles(40);
    if (!trace_.close(h.sched.now() + 1000)) h.chk.fail("the pin trace %s was not written in full", vcd_path_.c_str());
    std::printf("pin trace %s: %zu rising TCK edges\n", vcd_path_.c_str(), trace_.tms_at_rise.size());
    if (h.ok()) {
      check_jtag_decode();
      check_spi_decode();
    } else {
      h.chk.fail("the traffic failed its own checks; the decode was not run");
    }
    return h.finish();
  }

 private:
  iwtop::Harness h;
  iw::Model ref_;
  VcdTrace trace_;
  std::string vcd_path_, tool_;
  std::vector<ScanExp> scans_;
  std::vector<FrameExp> frames_;
  uint64_t jtag_prev_rsp_ = 0;  // bits 36:0 of the next debug-chain capture
  uint64_t spi_prev_rsp_ = 0;   // the next frame's MISO response; zero after reset

  // ---- Pin trace and running ---------------------------------------------------------
  // The host pins as the drivers hold them (applied before the next edge) and the
  // design's outputs as evaluated after the last edge.
  void sample() {
    auto* d = h.dut();
    int v[kPins];
    v[kTck] = d->tck_i;
    v[kTms] = h.jtag.tms();
    v[kTdi] = h.jtag.tdi();
    v[kTdo] = d->tdo_o;
    v[kTrst] = h.jtag.trst_n();
    v[kSclk] = d->spi_sclk_i;
    v[kCsN] = h.spi.cs_n();
    v[kMosi] = h.spi.mosi();
    v[kMiso] = d->spi_miso_o;
    trace_.sample(h.sched.now(), v);
  }
  // The harness's loops with a pin sample after every scheduler edge.
  bool run_until(const std::function<bool()>& cond, uint64_t max_cycles, const char* what) {
    return h.run_until(
        [&] {
          sample();
          return cond();
        },
        max_cycles, what);
  }
  void run_cycles(uint64_t n) {
    uint64_t end = h.cycle() + n;
    run_until([&] { return h.cycle() >= end; }, n + 1, "cycles");
  }
  void wait_jtag() {
    run_until([&] { return h.jtag.idle(); }, 200000, "the JTAG driver");
    run_cycles(iwtop::kEventWindow + 2);
  }
  void wait_spi() {
    run_until([&] { return h.spi.idle(); }, 400000, "the SPI driver");
    run_cycles(iwtop::kEventWindow + 2);
  }

  // ---- Reference model ---------------------------------------------------------------
  // One register access on the model, then idle edges for the halt protocol to settle;
  // returns the read data.
  uint32_t ref_access(bool write, uint32_t addr, uint32_t data) {
    iw::BusPins bus{};
    iw::ChipPins chip{};
    uint32_t rdata = ref_.step({true, write, addr, data}, bus, chip, iw::ErrorEvents{});
    for (int i = 0; i < 8; ++i) ref_.step({false, false, 0, 0}, bus, chip, iw::ErrorEvents{});
    return rdata;
  }
  void ref_event(const iw::ErrorEvents& ev) {
    iw::BusPins bus{};
    iw::ChipPins chip{};
    ref_.step({false, false, 0, 0}, bus, chip, ev);
    for (int i = 0; i < 8; ++i) ref_.step({false, false, 0, 0}, bus, chip, iw::ErrorEvents{});
  }

  // ---- JTAG traffic ------------------------------------------------------------------
  void expect_ir(uint32_t opcode, const char* what) {
    scans_.push_back({true, lsb_bits(opcode, 4), lsb_bits(iw::jtag::kIrCapture, 4), what});
  }
  // A debug-chain frame executed in order: its capture is READY with the previous JTAG
  // access's address echo and read data; returns the model's read data.
  uint32_t expect_frame(bool write, uint32_t addr, uint32_t data, const std::string& what) {
    scans_.push_back({false, lsb_bits(record(write, addr, data), 38),
                      lsb_bits(kJtagReady | jtag_prev_rsp_, 38), what});
    uint32_t rdata = ref_access(write, addr, data);
    jtag_prev_rsp_ = (uint64_t(addr & 31) << 32) | (write ? 0 : rdata);
    return rdata;
  }
  // A read and its flush frame (a read of the identification register).
  uint32_t jtag_read(uint32_t addr) {
    char what[64];
    std::snprintf(what, sizeof what, "read of 0x%02X", addr);
    uint32_t want = expect_frame(false, addr, 0, what);
    expect_frame(false, kIdent, 0, std::string("flush after the ") + what);
    h.jtag_frame(false, addr, 0);
    int id = h.jtag_frame(false, kIdent, 0);
    wait_jtag();
    const auto& s = h.jtag.scan(id);
    IW_CHECK(h.chk, s.tdo.size() == 38 && s.tdo[37] && iwtop::lsb_value(s.tdo, 32, 5) == addr,
             "JTAG read of 0x%02X: flush capture not READY with the address", addr);
    uint32_t got = (uint32_t)iwtop::lsb_value(s.tdo, 0, 32);
    IW_CHECK(h.chk, got == want, "JTAG read of 0x%02X: 0x%08X, model 0x%08X", addr, got, want);
    return got;
  }

  // The worked example of "JTAG Debugging Principles", section 2.6, then reads of the
  // control and status registers.
  void jtag_traffic() {
    h.jtag.tms_bits(std::vector<bool>(5, true));
    h.jtag.idle_cycles(1 + (int)h.rng.range(0, 3));
    h.jtag.ir_scan(iw::jtag::kIrScanN, 4);
    expect_ir(iw::jtag::kIrScanN, "IR SCAN_N");
    h.jtag.dr_scan(lsb_bits(iw::jtag::kChainDebug, 4));
    scans_.push_back({false, lsb_bits(iw::jtag::kChainDebug, 4),
                      lsb_bits(iw::jtag::kSelCapture, 4), "select the debug chain"});
    h.jtag.ir_scan(iw::jtag::kIrIntest, 4);
    expect_ir(iw::jtag::kIrIntest, "IR INTEST");
    h.jtag_frame(true, kCtrl, kCtrlWorked);
    expect_frame(true, kCtrl, kCtrlWorked, "worked example write 1, 00000, 0x0000003F");
    wait_jtag();
    uint32_t ctrl = jtag_read(kCtrl);
    IW_CHECK(h.chk, ctrl == kCtrlReadback, "control reads 0x%08X, the specification says 0x%02X",
             ctrl, kCtrlReadback);
    jtag_read(kStatus);
  }

  // ---- SPI traffic -------------------------------------------------------------------
  // An executed frame: the response to it is DONE, the address and the read data.
  int spi_frame(bool write, uint32_t addr, uint32_t data, const std::string& what) {
    frames_.push_back({record(write, addr, data), spi_prev_rsp_, what});
    uint32_t rdata = ref_access(write, addr, data);
    spi_prev_rsp_ = kSpiDone | (uint64_t(addr & 31) << 32) | (write ? 0 : rdata);
    int id = h.spi_frame(write, addr, data);
    wait_spi();
    return id;
  }
  void spi_traffic() {
    const uint32_t wp0 = wp(0, kAddrValue);
    // The resume of the worked example's halt, then a watchpoint register written and
    // read back around a frame with a leading 1 (dropped with a frame error).
    spi_frame(true, kCtrl, 0, "write control 0");
    spi_frame(true, kCause, 0xFFFFFFFFu, "write ones to the cause");
    spi_frame(true, wp0, 0x5A3C96E1u, "write watchpoint 0 address value");
    uint64_t bad = (uint64_t(1) << 39) | record(false, kIdent, 0);
    frames_.push_back({bad, spi_prev_rsp_, "frame with a leading 1"});
    ref_event(iw::ErrorEvents{false, false, true, false});
    spi_prev_rsp_ = kSpiError;
    h.spi.send_word(bad, 40, h.spi_timing());
    wait_spi();
    spi_frame(false, wp0, 0, "read watchpoint 0 address value");
    spi_frame(false, kStatus, 0, "read status");
    IW_CHECK(h.chk, !h.dut()->break_o, "break_o still high after the resume over SPI");
  }
  // An SPI write whose CS_n-low period overlaps a debug-chain scan held in Shift-DR with
  // TCK stopped: it is refused, the write does not happen, and the next response is BUSY.
  void collision() {
    const uint32_t wp0 = wp(0, kAddrValue);
    std::vector<bool> bits = lsb_bits(record(false, kIdent, 0), 38);
    scans_.push_back({false, bits, lsb_bits(kJtagReady | jtag_prev_rsp_, 38),
                      "read of the identification register held in Shift-DR"});
    h.jtag.goto_state(iw::tap::kCaptureDr);
    h.jtag.tms_bits({false});
    int id = h.jtag.shift(std::vector<bool>(bits.begin(), bits.begin() + 8), false);
    h.jtag.wait_ps(4000000);
    h.jtag.shift(std::vector<bool>(bits.begin() + 8, bits.end()), true, id);
    h.jtag.goto_state(iw::tap::kUpdateDr);
    h.jtag.goto_state(iw::tap::kRunIdle);
    frames_.push_back({record(true, wp0, 0xFFFF0000u), spi_prev_rsp_,
                       "write refused by the JTAG access window"});
    h.spi_frame(true, wp0, 0xFFFF0000u, iwtop::kTagExpectBusy);
    run_until([&] { return h.jtag.idle() && h.spi.idle(); }, 400000, "the collision");
    run_cycles(iwtop::kEventWindow + 2);
    ref_event(iw::ErrorEvents{false, false, false, true});
    uint32_t ident = ref_access(false, kIdent, 0);
    jtag_prev_rsp_ = (uint64_t(kIdent) << 32) | ident;
    spi_prev_rsp_ = kSpiBusy;
    spi_frame(false, wp0, 0, "read watchpoint 0 address value after the refusal");
    spi_frame(false, kIdent, 0, "read identification");
  }

  // ---- sigrok-cli --------------------------------------------------------------------
  // Runs sigrok-cli on the trace with one decoder and one annotation list; returns the
  // annotation texts of that decoder instance, or fails.
  bool decode(const std::string& decoder, const std::string& annotations, const char* what,
              std::vector<std::string>& texts, bool may_be_empty = false) {
    std::string out_path = vcd_path_ + "." + what + ".txt", err_path = vcd_path_ + "." + what + ".err";
    // Read at 10 ps a sample: every pin edge the decoders use lies 10 ns or more from the
    // clock edge that samples it, and reading at 1 ps takes five times as long.
    std::vector<std::string> argv = {tool_, "-i", vcd_path_, "-I", "vcd:downsample=10", "-P",
                                     decoder, "-A", annotations};
    std::string line_cmd;
    for (const auto& a : argv) line_cmd += (line_cmd.empty() ? "" : " ") + a;
    std::printf("decode %s: %s\n", what, line_cmd.c_str());
    std::fflush(stdout);
    pid_t child = fork();
    if (child < 0) {
      h.chk.fail("fork: %s", std::strerror(errno));
      return false;
    }
    if (child == 0) {
      int out = ::open(out_path.c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
      int err = ::open(err_path.c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
      if (out < 0 || err < 0) _exit(126);
      dup2(out, 1);
      dup2(err, 2);
      std::vector<char*> cargv;
      for (auto& a : argv) cargv.push_back(&a[0]);
      cargv.push_back(nullptr);
      execvp(cargv[0], cargv.data());
      std::fprintf(stderr, "cannot start %s: %s\n", cargv[0], std::strerror(errno));
      _exit(127);
    }
    auto start = std::chrono::steady_clock::now();
    int status = 0;
    for (;;) {
      pid_t done = waitpid(child, &status, WNOHANG);
      if (done == child) break;
      if (done < 0) {
        h.chk.fail("waitpid: %s", std::strerror(errno));
        return false;
      }
      if (std::chrono::steady_clock::now() - start > std::chrono::seconds(kToolTimeoutS)) {
        kill(child, SIGKILL);
        waitpid(child, &status, 0);
        h.chk.fail("decode %s: sigrok-cli did not finish within %d s", what, kToolTimeoutS);
        return false;
      }
      std::this_thread::sleep_for(std::chrono::milliseconds(5));
    }
    double secs = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    std::string err_text = slurp(err_path);
    if (!WIFEXITED(status) || WEXITSTATUS(status) != 0 || !err_text.empty()) {
      h.chk.fail("decode %s: sigrok-cli exit status %d, stderr: %.300s", what,
                 WIFEXITED(status) ? WEXITSTATUS(status) : -1, err_text.c_str());
      return false;
    }
    std::istringstream lines(slurp(out_path));
    std::string line, prefix = decoder.substr(0, decoder.find(':')) + "-1: ";
    texts.clear();
    size_t unparsed = 0;
    while (std::getline(lines, line)) {
      if (line.rfind(prefix, 0) == 0) {
        texts.push_back(line.substr(prefix.size()));
      } else if (++unparsed <= 3) {
        h.chk.fail("decode %s: unparsed line '%.120s'", what, line.c_str());
      }
    }
    std::printf("decode %s: %zu annotations in %.2f s\n", what, texts.size(), secs);
    if (unparsed) return false;
    if (texts.empty() && !may_be_empty) {
      h.chk.fail("decode %s: no annotations", what);
      return false;
    }
    h.chk.count_check();
    return true;
  }
  static std::string slurp(const std::string& path) {
    std::ifstream in(path);
    std::stringstream ss;
    ss << in.rdbuf();
    return ss.str();
  }
  // Compares a decoded list with the expected one, reporting the first difference.
  void compare(const char* what, const std::vector<std::string>& got,
               const std::vector<std::string>& want, const std::vector<std::string>& labels) {
    size_t n = std::min(got.size(), want.size());
    for (size_t i = 0; i < n; ++i) {
      if (got[i] != want[i]) {
        h.chk.fail("%s %zu (%s): sigrok decoded '%s', expected '%s'", what, i,
                   i < labels.size() ? labels[i].c_str() : "", got[i].c_str(), want[i].c_str());
        return;
      }
    }
    if (got.size() != want.size()) {
      h.chk.fail("%s: sigrok decoded %zu, expected %zu", what, got.size(), want.size());
      return;
    }
    h.chk.count_check();
    std::printf("%s: %zu decoded, all as expected\n", what, n);
  }

  // ---- JTAG decode -------------------------------------------------------------------
  std::string jtag_decoder() const {
    return "jtag:tck=tck:tms=tms:tdi=tdi:tdo=tdo:trst=trst";
  }
  void check_jtag_decode() {
    std::vector<std::string> texts;
    if (decode(jtag_decoder(), "jtag=" + states_list() + ":bitstring-tdi:bitstring-tdo",
               "jtag_states", texts)) {
      std::vector<std::string> states, strings, want_strings, labels;
      for (const auto& t : texts) (t.find(':') == std::string::npos ? states : strings).push_back(t);
      // Bit strings: TDI then TDO at each Update state, "XR TDI: bits (0xhex), n bits".
      for (const auto& s : scans_) {
        for (int tdo = 0; tdo < 2; ++tdo) {
          const std::vector<bool>& bits = tdo ? s.tdo : s.tdi;
          std::string b = bitstring(bits);
          char tail[64];
          std::snprintf(tail, sizeof tail, " (0x%llx), %zu bits",
                        (unsigned long long)iwtop::lsb_value(bits), bits.size());
          want_strings.push_back(std::string(s.ir ? "IR" : "DR") + (tdo ? " TDO: " : " TDI: ") + b +
                                 tail);
          labels.push_back(s.what + (tdo ? ", TDO" : ", TDI"));
        }
      }
      compare("JTAG bit string", strings, want_strings, labels);
      check_states(states);
    }
    // The per-bit rows: every shifted bit, first shifted first, across all scans.
    std::vector<std::string> want_tdi, want_tdo, bit_labels;
    for (const auto& s : scans_)
      for (size_t i = 0; i < s.tdi.size(); ++i) {
        want_tdi.push_back(s.tdi[i] ? "1" : "0");
        want_tdo.push_back(s.tdo[i] ? "1" : "0");
        bit_labels.push_back(s.what + ", bit " + std::to_string(i));
      }
    if (decode(jtag_decoder(), "jtag=bit-tdi", "jtag_bit_tdi", texts))
      compare("JTAG TDI bit", texts, want_tdi, bit_labels);
    if (decode(jtag_decoder(), "jtag=bit-tdo", "jtag_bit_tdo", texts))
      compare("JTAG TDO bit", texts, want_tdo, bit_labels);
  }
  static std::string states_list() {
    std::string list;
    for (int code = 0; code < 16; ++code) {
      std::string name = state_name(code);
      for (auto& c : name) c = (char)std::tolower(c);
      list += (list.empty() ? "" : ":") + name;
    }
    return list;
  }
  // The decoder names the state held before each rising TCK edge from the second on,
  // walking from Run-Test/Idle (it ignores TRST_n); the first five edges of the trace
  // have TMS high, so from the fifth edge on its walk is the TAP's: Test-Logic-Reset,
  // then the IEEE 1149.1 state diagram over the TMS the test drove.
  void check_states(const std::vector<std::string>& states) {
    const auto& tms = trace_.tms_at_rise;
    if (tms.size() < 6 || !tms[0] || !tms[1] || !tms[2] || !tms[3] || !tms[4]) {
      h.chk.fail("JTAG trace does not start with five TCK edges with TMS high");
      return;
    }
    std::vector<std::string> want, labels;
    int state = iw::tap::kReset;  // after the fifth edge
    for (size_t edge = 5; edge <= tms.size(); ++edge) {
      // Annotation edge-1 names the state after this edge (edge counted from 1).
      if (edge > 5) state = ieee_next(state, tms[edge - 1]);
      if (edge < tms.size()) {
        want.push_back(state_name(state));
        labels.push_back("after rising TCK edge " + std::to_string(edge));
      }
    }
    if (states.size() + 1 != tms.size()) {
      h.chk.fail("JTAG states: sigrok named %zu states for %zu rising TCK edges (expected %zu)",
                 states.size(), tms.size(), tms.size() - 1);
      return;
    }
    std::vector<std::string> tail(states.begin() + 4, states.end());
    compare("JTAG state", tail, want, labels);
  }
  // IEEE 1149.1 TAP state diagram, written out here rather than taken from the driver.
  static int ieee_next(int s, bool tms) {
    using namespace iw::tap;
    static const int on0[16] = {kShiftDr, kPauseDr, kShiftDr,  kPauseDr,  kCaptureIr, kRunIdle,
                                kShiftDr, kCaptureDr, kShiftIr, kPauseIr, kShiftIr,  kPauseIr,
                                kRunIdle, kRunIdle, kShiftIr, kRunIdle};
    static const int on1[16] = {kUpdateDr, kUpdateDr, kExit1Dr, kExit2Dr, kReset,    kSelectDr,
                                kExit1Dr,  kSelectIr, kUpdateIr, kUpdateIr, kExit1Ir, kExit2Ir,
                                kSelectDr, kSelectDr, kExit1Ir, kReset};
    return tms ? on1[s & 15] : on0[s & 15];
  }

  // Hex words to ten digits; anything else is left as it is and so mismatches.
  static std::vector<std::string> widen(const std::vector<std::string>& words) {
    std::vector<std::string> out;
    for (const auto& w : words) {
      bool is_hex = !w.empty() && w.size() <= 10 &&
                    w.find_first_not_of("0123456789ABCDEF") == std::string::npos;
      out.push_back(is_hex ? std::string(10 - w.size(), '0') + w : w);
    }
    return out;
  }

  // ---- SPI decode --------------------------------------------------------------------
  std::string spi_decoder(int wordsize) const {
    return "spi:clk=sclk:miso=miso:mosi=mosi:cs=cs_n:cpol=0:cpha=0:bitorder=msb-first:"
           "cs_polarity=active-low:wordsize=" +
           std::to_string(wordsize);
  }
  void check_spi_decode() {
    // Word size 8: five bytes a frame, MSB first; the transfer rows join a CS_n-low
    // period's bytes. Word size 40: one word a frame.
    std::vector<std::string> mosi8, miso8, labels8, mosi_xfer, miso_xfer, mosi40, miso40, labels;
    for (const auto& f : frames_) {
      std::string mx, sx;
      for (int byte = 4; byte >= 0; --byte) {
        std::string m = hex((f.mosi >> (8 * byte)) & 0xFF, 2), s = hex((f.miso >> (8 * byte)) & 0xFF, 2);
        mosi8.push_back(m);
        miso8.push_back(s);
        labels8.push_back(f.what + ", byte " + std::to_string(4 - byte));
        mx += (mx.empty() ? "" : " ") + m;
        sx += (sx.empty() ? "" : " ") + s;
      }
      mosi_xfer.push_back(mx);
      miso_xfer.push_back(sx);
      mosi40.push_back(hex(f.mosi, 10));
      miso40.push_back(hex(f.miso, 10));
      labels.push_back(f.what);
    }
    std::vector<std::string> texts;
    if (decode(spi_decoder(8), "spi=mosi-data", "spi8_mosi", texts))
      compare("SPI MOSI byte", texts, mosi8, labels8);
    if (decode(spi_decoder(8), "spi=miso-data", "spi8_miso", texts))
      compare("SPI MISO byte", texts, miso8, labels8);
    if (decode(spi_decoder(8), "spi=mosi-transfer", "spi8_mosi_transfer", texts))
      compare("SPI MOSI transfer", texts, mosi_xfer, labels);
    if (decode(spi_decoder(8), "spi=miso-transfer", "spi8_miso_transfer", texts))
      compare("SPI MISO transfer", texts, miso_xfer, labels);
    // A word is printed with %02X, so without leading zeros beyond two digits.
    if (decode(spi_decoder(40), "spi=mosi-data", "spi40_mosi", texts))
      compare("SPI MOSI 40-bit word", widen(texts), mosi40, labels);
    if (decode(spi_decoder(40), "spi=miso-data", "spi40_miso", texts))
      compare("SPI MISO 40-bit word", widen(texts), miso40, labels);
    // The decoder warns of a CS_n rise within a word; a run must show none.
    if (decode(spi_decoder(40), "spi=warnings", "spi40_warnings", texts, true))
      IW_CHECK(h.chk, texts.empty(), "SPI decoder warning: %s", texts[0].c_str());
  }
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  return bench.run();
}
