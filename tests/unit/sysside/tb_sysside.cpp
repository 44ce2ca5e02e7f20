// System-domain core (host arbiter, register file, bus sample, watchpoints, halt
// control, mailbox) against the reference model, every clock: halt and mailbox pins,
// the arbitrated access and every read's data. The JTAG and SPI sides are driven as
// iw_jchan_sys and iw_spi_port present them. +test= selects the scenario. trig_o and
// aux_addr_o are compared on every clock, the auxiliary port's strobes with the access
// decode before every edge; a stand-in companion (iw::AuxCompanion) answers on
// aux_rdata_i from its flops.
#include <algorithm>
#include <deque>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vtb_sysside.h"
#include "iw_model.h"
#include "iw_sim.h"
#include "verilated.h"

namespace {

// A check of a W1C or sticky bit, counted for the run's figures.
#define W1C_CHECK(cond, ...)                 \
  do {                                       \
    ++n_w1c_checks_;                         \
    IW_CHECK(check_, cond, __VA_ARGS__);     \
  } while (0)

using iw::reg::wp;
namespace reg = iw::reg;

constexpr uint64_t kClkPeriodPs = 2000;
enum Port { kJtag = 0, kSpi = 1, kAnyPort = 2 };
const char* const kPortNames[2] = {"JTAG", "SPI"};

// Inputs of the core for the next rising edge.
struct Drive {
  bool js_acc_valid = false, js_acc_write = false;
  uint32_t js_acc_addr = 0, js_acc_wdata = 0;
  bool js_active = false, js_len_err = false, js_overrun = false;
  bool sp_req = false, sp_write = false;
  uint32_t sp_addr = 0, sp_wdata = 0;
  bool sp_frame_active = false, sp_frame_err = false;
  iw::BusPins bus{false, 0, 0, 0, 0};
  iw::ChipPins chip{false, false, 0};
};

struct Request {
  bool write;
  uint32_t addr, wdata;
  bool done = false;
  uint32_t rdata = 0;
  uint64_t edge = 0;  // edge on which it was performed
};

class Bench {
 public:
  Bench(int argc, char** argv)
      : args_(argc, argv),
        rng_(args_.num("seed", 1)),
        check_("sysside/" + args_.str("test", "random")),
        sched_(rng_),
        ctx_(new VerilatedContext) {
    ctx_->commandArgs(argc, argv);
    ctx_->randSeed(int(args_.num("seed", 1)));
    dut_ = std::make_unique<Vtb_sysside>(ctx_.get());
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    dut_->eval();  // the build's sizes, constant outputs
    cfg_.num_wp = dut_->num_wp_o;
    cfg_.addr_w = dut_->addr_w_o;
    cfg_.data_w = dut_->data_w_o;
    cfg_.ext_bscan = dut_->ext_bscan_o;
    model_ = std::make_unique<iw::Model>(cfg_);
    sched_.add_clock(kClkPeriodPs, rng_.range(1, kClkPeriodPs - 1));
    cycles_ = args_.num("cycles", 20000);
    trace_ = args_.has("trace");
    overlap_ = args_.has("overlap");
    // Clocks with CS_n high before the commit, beyond the first: 0 to this many.
    commit_wait_max_ = args_.num("commit_wait_max", 1);
    dog_ = std::make_unique<iw::Watchdog>(check_, args_.num("watchdog", cycles_ * 20 + 200000));
  }

  int run() {
    std::string test = args_.str("test", "random");
    std::printf("sysside: test %s NUM_WP=%d ADDR_W=%d DATA_W=%d seed %llu\n", test.c_str(), cfg_.num_wp,
                cfg_.addr_w, cfg_.data_w, (unsigned long long)args_.num("seed", 1));
    if (test == "init") {
      random_start();
    }
    power_on_reset();
    if (test == "regs") test_regs();
    else if (test == "random") test_random(false);
    else if (test == "reset_mid") test_random(true);
    else if (test == "init") test_init();
    else if (test == "landing") test_landing();
    else if (test == "dbgrq") test_dbgrq();
    else if (test == "monitor") test_monitor();
    else if (test == "capture") test_capture();
    else if (test == "arb") test_arb();
    else if (test == "land2") test_land2();
    else check_.fail("unknown +test=%s", test.c_str());
    // Let queued traffic finish, then a last full readback against the model.
    drain();
    for (uint32_t a = 0; a < 32; ++a)
      if (a != reg::kMboxData) access(false, a, 0, kAnyPort);
    dut_->final();
    if (halts_measured_ > 0)
      std::printf("MEASURE break_latency_min=%llu max=%llu halts=%llu\n", (unsigned long long)lat_min_,
                  (unsigned long long)lat_max_, (unsigned long long)halts_measured_);
    std::printf("MEASURE edges=%llu accesses=%llu reads=%llu refused=%llu\n", (unsigned long long)edge_,
                (unsigned long long)n_access_, (unsigned long long)n_reads_, (unsigned long long)n_refused_);
    return check_.finish();
  }

 private:
  // ---------------------------------------------------------------- clocking
  void apply() {
    dut_->js_acc_valid_i = d_.js_acc_valid;
    dut_->js_acc_write_i = d_.js_acc_write;
    dut_->js_acc_addr_i = d_.js_acc_addr & 0x1Fu;
    dut_->js_acc_wdata_i = d_.js_acc_wdata;
    dut_->js_active_i = d_.js_active;
    dut_->js_len_err_i = d_.js_len_err;
    dut_->js_overrun_i = d_.js_overrun;
    dut_->sp_req_i = d_.sp_req;
    dut_->sp_write_i = d_.sp_write;
    dut_->sp_addr_i = d_.sp_addr & 0x1Fu;
    dut_->sp_wdata_i = d_.sp_wdata;
    dut_->sp_frame_active_i = d_.sp_frame_active;
    dut_->sp_frame_err_i = d_.sp_frame_err;
    dut_->bus_valid_i = d_.bus.valid;
    dut_->bus_addr_i = d_.bus.addr;
    dut_->bus_data_i = d_.bus.data;
    dut_->bus_ctrl_i = d_.bus.ctrl & 0x1Fu;
    dut_->bus_extern_i = d_.bus.ext & 7u;
    dut_->ext_halt_i = d_.bus.ext_halt;
    dut_->aux_rdata_i = aux_pins_.rdata(dut_->aux_addr_o);
    dut_->mbox_h2c_ready_i = d_.chip.h2c_ready;
    dut_->mbox_c2h_valid_i = d_.chip.c2h_valid;
    dut_->mbox_c2h_data_i = d_.chip.c2h_data;
  }

  void advance(bool rising) {
    iw::Scheduler::Edge edge;
    if (!sched_.next(edge) || edge.rising != rising) check_.fail("scheduler out of step");
    ctx_->time(sched_.now());
    check_.set_time(sched_.now());
    dut_->clk_i = rising;
    dut_->eval();
  }

  void check_outputs(const char* when) {
    iw::ModelOutputs o = model_->outputs();
    bool ok = dut_->break_o == o.brk && dut_->freeze_o == o.freeze && dut_->dbgack_o == o.dbgack &&
              dut_->intdis_o == o.intdis && dut_->monitor_irq_o == o.monitor_irq &&
              dut_->mbox_h2c_valid_o == o.h2c_valid && dut_->mbox_c2h_ready_o == o.c2h_ready &&
              (!o.h2c_valid || dut_->mbox_h2c_data_o == o.h2c_data) &&
              (dut_->trig_o & wpmask()) == o.trig && dut_->aux_addr_o == o.aux_addr;
    IW_CHECK(check_, ok,
             "%s, edge %llu: pins break %d freeze %d dbgack %d intdis %d irq %d h2c_valid %d h2c_data "
             "0x%08x c2h_ready %d trig 0x%x aux_addr 0x%02x; model %d %d %d %d %d %d 0x%08x %d 0x%x 0x%02x (model "
             "cause 0x%03x ctrl 0x%02x)",
             when, (unsigned long long)edge_, dut_->break_o, dut_->freeze_o, dut_->dbgack_o, dut_->intdis_o,
             dut_->monitor_irq_o, dut_->mbox_h2c_valid_o, dut_->mbox_h2c_data_o, dut_->mbox_c2h_ready_o,
             dut_->trig_o, dut_->aux_addr_o, o.brk, o.freeze, o.dbgack, o.intdis, o.monitor_irq, o.h2c_valid,
             o.h2c_data, o.c2h_ready, o.trig, o.aux_addr,
             model_->peek(reg::kCause), model_->peek(reg::kCtrl));
  }

  // One clock: inputs for the next edge, checks before it, the edge, the model step,
  // checks after it, then the falling edge.
  void tick() {
    if (!dog_->tick()) {
      if (!dog_expired_) std::printf("watchdog expired in test\n");
      dog_expired_ = true;
      throw std::runtime_error("watchdog");
    }
    background();
    drive_agents();
    apply();
    dut_->eval();

    if (!in_reset_) {
      check_outputs("before the edge");  // outputs are flops: no change on the inputs
      // Arbitration, as the specification's "Host arbitration" describes it.
      if (d_.sp_frame_active && !prev_frame_active_) frame_overlap_ = false;
      if (d_.sp_frame_active && d_.js_active) frame_overlap_ = true;
      bool refuse = d_.sp_req && (d_.js_active || frame_overlap_);
      iw::HostAccess acc{false, false, 0, 0};
      Port by = kJtag;
      if (d_.js_acc_valid) {
        acc = iw::HostAccess{true, d_.js_acc_write, d_.js_acc_addr & 0x1Fu, d_.js_acc_wdata};
      } else if (d_.sp_req && !refuse) {
        acc = iw::HostAccess{true, d_.sp_write, d_.sp_addr & 0x1Fu, d_.sp_wdata};
        by = kSpi;
      }
      bool grant = d_.sp_req && !refuse;
      IW_CHECK(check_, dut_->ha_acc_valid_o == acc.valid && dut_->ha_spi_grant_o == grant &&
                           dut_->ha_spi_refuse_o == refuse,
               "edge %llu: arbiter valid %d grant %d refuse %d, expected %d %d %d (js_acc %d js_active %d "
               "sp_req %d frame overlap %d)",
               (unsigned long long)edge_ + 1, dut_->ha_acc_valid_o, dut_->ha_spi_grant_o,
               dut_->ha_spi_refuse_o, acc.valid, grant, refuse, d_.js_acc_valid, d_.js_active, d_.sp_req,
               frame_overlap_);
      if (acc.valid) {
        IW_CHECK(check_, dut_->ha_acc_write_o == acc.write && dut_->ha_acc_addr_o == acc.addr &&
                             (!acc.write || dut_->ha_acc_wdata_o == acc.wdata),
                 "edge %llu: arbitrated access write %d addr 0x%02x wdata 0x%08x, expected %d 0x%02x 0x%08x",
                 (unsigned long long)edge_ + 1, dut_->ha_acc_write_o, dut_->ha_acc_addr_o,
                 dut_->ha_acc_wdata_o, acc.write, acc.addr, acc.wdata);
      }
      uint32_t rdata_pin = dut_->dr_rdata_o;
      if (trace_)
        std::printf("TRACE edge %llu: js acc %d w%d a%02x d%08x act %d len %d ovr %d | sp req %d w%d a%02x "
                    "d%08x fa %d ferr %d ovl %d | bus %d %08x %08x %02x %x | chip %d %d %08x | arb %d %d %d\n",
                    (unsigned long long)edge_ + 1, d_.js_acc_valid, d_.js_acc_write, d_.js_acc_addr,
                    d_.js_acc_wdata, d_.js_active, d_.js_len_err, d_.js_overrun, d_.sp_req, d_.sp_write,
                    d_.sp_addr, d_.sp_wdata, d_.sp_frame_active, d_.sp_frame_err, frame_overlap_, d_.bus.valid,
                    d_.bus.addr, d_.bus.data, d_.bus.ctrl, d_.bus.ext, d_.chip.h2c_ready, d_.chip.c2h_valid,
                    d_.chip.c2h_data, dut_->ha_acc_valid_o, dut_->ha_spi_grant_o, dut_->ha_spi_refuse_o);
      iw::ErrorEvents ev{d_.js_len_err, d_.js_overrun, d_.sp_frame_err, refuse};
      // The auxiliary port's pins: valid the AUX_DATA decode, write and write data of every
      // access and 0 between accesses, aux_addr_o the INDEX flop.
      iw::AuxStrobe aux = model_->aux_strobe(acc);
      IW_CHECK(check_, dut_->aux_valid_o == aux.valid && dut_->aux_write_o == aux.write &&
                           dut_->aux_wdata_o == aux.wdata && dut_->aux_addr_o == aux.addr,
               "edge %llu: aux port valid %d write %d addr 0x%02x wdata 0x%08x, expected %d %d 0x%02x 0x%08x",
               (unsigned long long)edge_ + 1, dut_->aux_valid_o, dut_->aux_write_o, dut_->aux_addr_o,
               dut_->aux_wdata_o, aux.valid, aux.write, aux.addr, aux.wdata);
      const bool aux_valid = dut_->aux_valid_o, aux_write = dut_->aux_write_o;
      const uint32_t aux_index = dut_->aux_addr_o, aux_wdata = dut_->aux_wdata_o;

      advance(true);
      if (aux_valid) aux_pins_.access(aux_write, aux_index, aux_wdata);
      ++edge_;
      uint32_t rdata = model_->step(acc, d_.bus, d_.chip, ev);
      if (acc.valid) {
        ++n_access_;
        if (!acc.write) {
          ++n_reads_;
          IW_CHECK(check_, rdata_pin == rdata, "edge %llu: %s read of 0x%02x returned 0x%08x, expected 0x%08x",
                   (unsigned long long)edge_, kPortNames[by], acc.addr, rdata_pin, rdata);
        }
      }
      if (refuse) ++n_refused_;
      // Completion of the agents' requests.
      if (d_.js_acc_valid && jtag_.cur) finish(jtag_, rdata);
      if (d_.sp_req && spi_.cur) {
        if (refuse) {
          spi_.cur->done = false;  // BUSY in the next response: the host sends it again
          ++spi_.retries;
        } else {
          finish(spi_, rdata);
        }
      }
      check_outputs("after the edge");
      measure_latency();
    } else {
      advance(true);
      model_->reset();
      check_outputs("in reset");
    }
    prev_frame_active_ = d_.sp_frame_active;
    // Pulses last one clock.
    d_.js_acc_valid = d_.js_len_err = d_.js_overrun = false;
    d_.sp_req = d_.sp_frame_err = false;
    advance(false);
    if (!in_reset_) check_outputs("at the falling edge");
  }

  void ticks(uint64_t n) {
    for (uint64_t i = 0; i < n; ++i) tick();
  }

  // ---------------------------------------------------------------- reset
  void power_on_reset() {
    // rst_ni is driven as an edge (high, then low), as a reset driver does.
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    dut_->eval();
    assert_reset();
    ticks(3);
    release_reset();
  }

  void assert_reset() {
    dut_->rst_ni = 0;  // asynchronous, between edges
    dut_->eval();
    in_reset_ = true;
    model_->reset();
    reset_agents();
    check_outputs("on reset assertion");
  }

  void release_reset() {
    dut_->rst_ni = 1;  // away from the rising edge
    dut_->eval();
    in_reset_ = false;
    prev_frame_active_ = false;
    frame_overlap_ = false;
    first_hit_edge_ = 0;
    have_first_hit_ = false;
  }

  // Random initial state, reset asserted from the start and held across clocks with
  // random inputs (accesses, events, bus cycles, chip words): the pins stay at their
  // reset values throughout.
  void random_start() {
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    dut_->eval();
    assert_reset();
    for (int i = 0; i < 20; ++i) {
      d_.bus = random_bus();
      d_.js_acc_valid = rng_.chance(0.3);
      d_.js_acc_write = rng_.chance(0.5);
      d_.js_acc_addr = uint32_t(rng_.bits(5));
      d_.js_acc_wdata = uint32_t(rng_.bits(32));
      d_.js_active = d_.js_acc_valid;
      d_.sp_req = !d_.js_acc_valid && rng_.chance(0.3);
      d_.sp_write = rng_.chance(0.5);
      d_.sp_addr = uint32_t(rng_.bits(5));
      d_.sp_wdata = uint32_t(rng_.bits(32));
      d_.js_len_err = rng_.chance(0.3);
      d_.sp_frame_err = rng_.chance(0.3);
      d_.chip = iw::ChipPins{rng_.chance(0.5), rng_.chance(0.5), uint32_t(rng_.bits(32))};
      hold_jtag_ = hold_spi_ = chip_hold_ = bus_override_ = true;
      tick();
    }
    hold_jtag_ = hold_spi_ = chip_hold_ = bus_override_ = false;
    d_ = Drive{};
  }

  // ---------------------------------------------------------------- agents
  struct Agent {
    std::deque<Request*> queue;
    Request* cur = nullptr;
    int state = 0;  // 0 idle, 1 pre, 2 access, 3 post / gap, 4 noise
    uint64_t count = 0;
    uint64_t retries = 0;
    bool noise_err = false;
  };

  void finish(Agent& a, uint32_t rdata) {
    a.cur->done = true;
    a.cur->rdata = rdata;
    a.cur->edge = edge_;
    a.cur = nullptr;
  }

  void reset_agents() {
    // A request in flight is dropped, never repeated.
    for (Agent* a : {&jtag_, &spi_}) {
      if (a->cur) a->cur->done = true;
      for (Request* r : a->queue) r->done = true;
      a->queue.clear();
      a->cur = nullptr;
      a->state = 0;
      a->count = rng_.range(2, 6);
    }
    d_.js_active = d_.sp_frame_active = false;
    forced_ = false;
  }

  // JTAG side: a window (js_active) of at least four clocks around a one-clock access,
  // as iw_jchan_sys presents a debug-chain scan; noise windows carry no access.
  void drive_jtag() {
    Agent& a = jtag_;
    switch (a.state) {
      case 0:
        d_.js_active = false;
        if (a.count > 0) {
          --a.count;
          break;
        }
        // Without +overlap, no window opens while an SPI frame has CS_n low (a commit
        // may still fall inside a window).
        if (!overlap_ && spi_.state == 1) break;
        if (!a.queue.empty()) {
          a.cur = a.queue.front();
          a.queue.pop_front();
          a.state = 1;
          a.count = rng_.range(3, 6);
          d_.js_active = true;
          --a.count;
        } else if (noise_ && rng_.chance(0.01)) {
          a.state = 4;
          a.count = rng_.range(4, 24);
          d_.js_active = true;
        }
        break;
      case 1:  // window open before the access
        d_.js_active = true;
        if (a.count > 0) {
          --a.count;
          break;
        }
        a.state = 2;
        [[fallthrough]];
      case 2:
        d_.js_active = true;
        d_.js_acc_valid = true;
        d_.js_acc_write = a.cur->write;
        d_.js_acc_addr = a.cur->addr;
        d_.js_acc_wdata = a.cur->wdata;
        a.state = 3;
        a.count = rng_.range(0, 3);
        break;
      case 3:  // window still open after the access
        if (a.count > 0) {
          --a.count;
          d_.js_active = true;
          break;
        }
        d_.js_active = false;
        a.state = 0;
        a.count = rng_.range(0, 8);
        break;
      case 4:  // noise window; a wrong-length scan ends it with a length event
        d_.js_active = true;
        if (a.count > 0) {
          --a.count;
          break;
        }
        d_.js_active = false;
        if (rng_.chance(0.3)) d_.js_len_err = true;
        a.state = 0;
        a.count = rng_.range(0, 8);
        break;
    }
  }

  // SPI side: synchronized CS_n low for a few clocks, one or two clocks with it high,
  // then the commit (sp_req) or a frame error; at least five clocks before the next.
  void drive_spi() {
    Agent& a = spi_;
    switch (a.state) {
      case 0:
        d_.sp_frame_active = false;
        if (a.count > 0) {
          --a.count;
          break;
        }
        if (!a.cur && !a.queue.empty()) {
          a.cur = a.queue.front();
          a.queue.pop_front();
        }
        if (!overlap_ && (jtag_.state != 0 || d_.js_active)) break;
        if (a.cur || (noise_ && rng_.chance(0.005))) {
          a.noise_err = !a.cur;
          a.state = 1;
          a.count = rng_.range(3, 40);
          d_.sp_frame_active = true;
          --a.count;
        }
        break;
      case 1:
        d_.sp_frame_active = true;
        if (a.count > 0) {
          --a.count;
          break;
        }
        d_.sp_frame_active = false;
        a.state = 3;
        a.count = rng_.range(0, commit_wait_max_);
        if (a.count > 1) ++n_late_commits_;
        break;
      case 3:  // CS_n seen high, commit on the edge after
        d_.sp_frame_active = false;
        if (a.count > 0) {
          --a.count;
          break;
        }
        if (a.noise_err) {
          d_.sp_frame_err = true;
        } else {
          d_.sp_req = true;
          d_.sp_write = a.cur->write;
          d_.sp_addr = a.cur->addr;
          d_.sp_wdata = a.cur->wdata;
        }
        a.state = 0;
        a.count = rng_.range(5, 12);
        break;
    }
  }

  void drive_agents() {
    if (forced_) {
      // A directed access landing on exactly this edge; the window or frame was opened
      // by prepare_landing().
      if (forced_port_ == kJtag) {
        d_.js_active = true;
        d_.js_acc_valid = true;
        d_.js_acc_write = forced_req_.write;
        d_.js_acc_addr = forced_req_.addr;
        d_.js_acc_wdata = forced_req_.wdata;
        jtag_.cur = &forced_req_;
        jtag_.state = 3;
        jtag_.count = 0;
      } else {
        d_.sp_frame_active = false;
        d_.sp_req = true;
        d_.sp_write = forced_req_.write;
        d_.sp_addr = forced_req_.addr;
        d_.sp_wdata = forced_req_.wdata;
        spi_.cur = &forced_req_;
        spi_.state = 0;
        spi_.count = 5;
      }
      forced_ = false;
      return;
    }
    if (in_reset_) {
      d_.js_active = d_.sp_frame_active = false;
      return;
    }
    if (!hold_jtag_) drive_jtag();
    if (!hold_spi_) drive_spi();
  }

  Port pick(Port p) { return p == kAnyPort ? Port(rng_.range(0, 1)) : p; }

  // A register access through one host, waited for; returns its read data.
  uint32_t access(bool write, uint32_t addr, uint32_t wdata, Port port) {
    Request r{write, addr & 0x1Fu, wdata};
    Agent& a = pick(port) == kJtag ? jtag_ : spi_;
    a.queue.push_back(&r);
    while (!r.done) tick();
    last_edge_ = r.edge;
    return r.rdata;
  }
  uint32_t read(uint32_t addr, Port port = kAnyPort) { return access(false, addr, 0, port); }
  void write(uint32_t addr, uint32_t wdata, Port port = kAnyPort) { access(true, addr, wdata, port); }

  // Posted accesses, not waited for: both hosts busy at once.
  void post(bool write, uint32_t addr, uint32_t wdata, Port port) {
    posted_.emplace_back(Request{write, addr & 0x1Fu, wdata});
    Agent& a = pick(port) == kJtag ? jtag_ : spi_;
    a.queue.push_back(&posted_.back());
  }

  void drain() {
    while (jtag_.cur || spi_.cur || !jtag_.queue.empty() || !spi_.queue.empty()) tick();
    posted_.clear();
  }

  // Opens the JTAG window or runs the SPI frame so that the next tick() performs the
  // access on its edge.
  void prepare_landing(Port port, bool write, uint32_t addr, uint32_t wdata) {
    drain();
    bool noise = noise_;
    noise_ = false;
    while (jtag_.state != 0 || spi_.state != 0 || d_.js_active || d_.sp_frame_active) tick();
    noise_ = noise;
    forced_req_ = Request{write, addr & 0x1Fu, wdata};
    forced_port_ = port;
    // Both agents held: no other window or frame until the landing.
    hold_jtag_ = hold_spi_ = true;
    if (port == kJtag) {
      for (int i = 0; i < 3; ++i) {
        d_.js_active = true;
        tick();
      }
    } else {
      for (int i = 0; i < 4; ++i) {
        d_.sp_frame_active = true;
        tick();
      }
      d_.sp_frame_active = false;
      tick();
    }
    hold_jtag_ = hold_spi_ = false;
    forced_ = true;
  }
  // The landing's own tick: returns the edge it landed on.
  uint64_t land(Port port, bool write, uint32_t addr, uint32_t wdata, const iw::BusPins* bus = nullptr) {
    prepare_landing(port, write, addr, wdata);
    if (bus) {
      bus_override_ = true;
      d_.bus = *bus;
    }
    tick();
    bus_override_ = false;
    IW_CHECK(check_, forced_req_.done, "directed %s access to 0x%02x not performed", kPortNames[port],
             forced_req_.addr);
    return forced_req_.edge;
  }

  // ---------------------------------------------------------------- background
  iw::BusPins random_bus() {
    iw::BusPins p{rng_.chance(0.7), uint32_t(rng_.bits(32)), uint32_t(rng_.bits(32)), uint32_t(rng_.bits(5)),
                  uint32_t(rng_.bits(3))};
    return p;
  }

  // Bus cycles biased to the targets: exact target with nOPC = 1, nRW = 1, near misses,
  // random cycles and idle clocks.
  iw::BusPins target_bus() {
    iw::BusPins p = random_bus();
    uint64_t pick = rng_.range(0, 99);
    if (targets_.empty() || pick >= 75) return p;
    uint32_t t = targets_[rng_.range(0, targets_.size() - 1)];
    p.valid = rng_.chance(0.85);
    if (pick < 40) {
      p.addr = t;
      p.ctrl = (p.ctrl & 0x16u) | 0x09u;  // nOPC = 1, nRW = 1, MAS and nTRANS random
    } else if (pick < 55) {
      p.addr = t;  // control random: nOPC or nRW may be 0
    } else {
      p.addr = t ^ (1u << rng_.range(0, cfg_.addr_w - 1));
      p.ctrl |= 0x09u;
    }
    return p;
  }

  void background() {
    if (!bus_override_) {
      switch (bus_mode_) {
        case kBusIdle: d_.bus = iw::BusPins{false, 0, 0, 0, 0}; break;
        case kBusRandom: d_.bus = random_bus(); break;
        case kBusTarget: d_.bus = target_bus(); break;
      }
    }
    if (chip_hold_) {
      // directed chip pins, set by the test
    } else if (chip_random_) {
      d_.chip.h2c_ready = rng_.chance(0.3);
      d_.chip.c2h_valid = rng_.chance(0.2);
      d_.chip.c2h_data = uint32_t(rng_.bits(32));
    } else {
      d_.chip = iw::ChipPins{false, false, 0};
    }
    if (events_random_) {
      if (rng_.chance(0.003)) d_.js_len_err = true;
      if (rng_.chance(0.003)) d_.js_overrun = true;
      // ext_halt_i now and then, whatever the halt state.
      if (!bus_override_ && rng_.chance(0.002)) d_.bus.ext_halt = true;
    }
  }

  // ---------------------------------------------------------------- latency
  // Break latency: the first cycle that hits (halt mode, not halted) is sampled at edge
  // k; break_o must rise at k + 1. The hit is the model's rule on the sampled cycle.
  void measure_latency() {
    bool brk = dut_->break_o;
    if (brk && !prev_break_) {
      bool wp_cause = (model_->peek(reg::kCause) & (0x7u | (1u << reg::kCauseExtBit))) != 0;
      if (wp_cause && have_first_hit_) {
        uint64_t lat = edge_ - first_hit_edge_;
        lat_min_ = std::min(lat_min_, lat);
        lat_max_ = std::max(lat_max_, lat);
        ++halts_measured_;
        IW_CHECK(check_, lat == 1, "break latency %llu clocks (cycle sampled at edge %llu, break at %llu)",
                 (unsigned long long)lat, (unsigned long long)first_hit_edge_, (unsigned long long)edge_);
      }
      have_first_hit_ = false;
    }
    if (brk) have_first_hit_ = false;
    prev_break_ = brk;
    // A fire with a halt action, or ext_halt_i, in the cycle now sampled (model).
    if (!brk && !have_first_hit_ && model_->halt_due()) {
      have_first_hit_ = true;
      first_hit_edge_ = edge_;
    }
  }

  // ---------------------------------------------------------------- utilities
  uint32_t amask() const { return cfg_.addr_w >= 32 ? 0xFFFFFFFFu : (1u << cfg_.addr_w) - 1u; }
  uint32_t dmask() const { return cfg_.data_w >= 32 ? 0xFFFFFFFFu : (1u << cfg_.data_w) - 1u; }
  uint32_t wpmask() const { return (1u << cfg_.num_wp) - 1u; }
  uint32_t all_causes() const {
    return wpmask() | (1u << reg::kCauseReqBit) | (1u << reg::kCauseExtBit) | (wpmask() << reg::kCauseMonLsb);
  }
  uint32_t ident() const {
    return reg::kIdentVersion | (uint32_t(cfg_.num_wp) << reg::kIdentNumWpLsb) |
           (cfg_.ext_bscan ? 1u << reg::kIdentExtBscanBit : 0u);
  }

  // The specification's example: stop on a write to one address with nOPC = 1.
  void arm_example(int n, uint32_t address, Port port = kAnyPort) {
    write(wp(n, reg::kCtrlValue), 0, port);
    write(wp(n, reg::kAddrValue), address, port);
    write(wp(n, reg::kAddrMask), 0, port);
    write(wp(n, reg::kDataValue), uint32_t(rng_.bits(32)), port);
    write(wp(n, reg::kDataMask), 0xFFFFFFFFu, port);
    write(wp(n, reg::kCtrlMask), 0xF6, port);
    write(wp(n, reg::kCtrlValue), 0x109, port);
  }

  void expect_read(uint32_t addr, uint32_t expect, const char* what, Port port = kAnyPort) {
    uint32_t got = read(addr, port);
    IW_CHECK(check_, got == expect, "%s: 0x%02x reads 0x%08x, the specification gives 0x%08x", what, addr, got,
             expect);
  }

  void w1c_expect_read(uint32_t addr, uint32_t expect, const char* what) {
    ++n_w1c_checks_;
    expect_read(addr, expect, what);
  }

  void expect_pins(bool brk, bool freeze, bool irq, const char* what) {
    IW_CHECK(check_, dut_->break_o == brk && dut_->freeze_o == freeze && dut_->monitor_irq_o == irq,
             "%s: break %d freeze %d irq %d, expected %d %d %d", what, dut_->break_o, dut_->freeze_o,
             dut_->monitor_irq_o, brk, freeze, irq);
  }

  // Resume: DBGRQ = 0, then ones to every cause and MON bit.
  void resume(Port port = kAnyPort) {
    read(reg::kStatus, port);
    read(reg::kCause, port);
    read(reg::kHitCtrl, port);
    read(reg::kHitAddr, port);
    read(reg::kHitData, port);
    uint32_t ctrl = model_->peek(reg::kCtrl);
    if (ctrl & reg::kCtrlDbgrq) write(reg::kCtrl, ctrl & ~reg::kCtrlDbgrq, port);
    write(reg::kCause, all_causes(), port);
  }

  void cover(bool reached, const char* what) { IW_CHECK(check_, reached, "cover point not reached: %s", what); }

  // ---------------------------------------------------------------- tests
  // Every address: reset value, access type, SBZ, reserved bits and addresses; W1C
  // with the event winning.
  void test_regs() {
    bus_mode_ = kBusIdle;
    // Reset values, read through both hosts; the mailbox data register last, as its
    // read of an empty mailbox sets C2H_EMPTY_READ.
    for (int port = 0; port < 2; ++port)
      for (uint32_t a = 0; a < 32; ++a) {
        if (a == reg::kMboxData) continue;
        uint32_t expect = 0;
        if (a == reg::kStatus) expect = reg::kStatIfen;  // IFEN = NOT intdis_o
        if (a == reg::kIdent) expect = ident();
        expect_read(a, expect, "reset value", Port(port));
        ++n_reset_reads_;
      }
    expect_read(reg::kMboxData, 0, "mailbox data, empty");
    expect_read(reg::kMboxCtrl, reg::kMbC2hEmptyRead, "C2H_EMPTY_READ after reading an empty mailbox");
    write(reg::kMboxCtrl, reg::kMbC2hEmptyRead);
    // The worked example: 0x3F reads back 0x37 (SBZ).
    write(reg::kCtrl, 0x3F);
    expect_read(reg::kCtrl, 0x37, "control after 0x3F");
    write(reg::kCtrl, 0);
    write(reg::kCause, all_causes());
    expect_read(reg::kCtrl, 0, "control after 0");
    expect_pins(false, false, false, "after DBGRQ released and REQ cleared");
    // Watchpoint register widths and the bits that read 0.
    for (int n = 0; n < cfg_.num_wp; ++n) {
      for (int i = 0; i < 8; ++i) write(wp(n, i), 0xFFFFFFFFu);
      expect_read(wp(n, reg::kAddrValue), amask(), "address value all ones");
      expect_read(wp(n, reg::kAddrMask), amask(), "address mask all ones");
      expect_read(wp(n, reg::kDataValue), dmask(), "data value all ones");
      expect_read(wp(n, reg::kDataMask), dmask(), "data mask all ones");
      expect_read(wp(n, reg::kCtrlValue), 0x1FFF, "control value all ones (bits 31:13 read 0)");
      expect_read(wp(n, reg::kCtrlMask), 0xFF, "control mask all ones (bits 31:8 read 0)");
      expect_read(wp(n, reg::kPass), 0xFFFF, "PASS all ones (bits 31:16 read 0)");
      // Index 7 is a global register: AUX_ADDR (0x0F), AUX_DATA (0x17), identification.
      if (wp(n, 7) == reg::kAuxAddr) expect_read(wp(n, 7), 0x800000FFu, "AUX_ADDR all ones");
      for (int i = 0; i < 7; ++i) write(wp(n, i), 0);
    }
    w1c_mailbox();
    w1c_status();
    w1c_cause();
    // Access type of every address: all ones, zero and random patterns, each followed
    // by a read of that address and of a random other one (the model says what reads).
    for (int round = 0; round < 3; ++round)
      for (uint32_t a = 0; a < 32; ++a) {
        uint32_t pattern = round == 0 ? 0xFFFFFFFFu : round == 1 ? 0u : uint32_t(rng_.bits(32));
        write(a, pattern);
        read(a);
        read(uint32_t(rng_.bits(5)));
        // Leave the core quiet: no halt, watchpoints off.
        if (model_->peek(reg::kCtrl) != 0) write(reg::kCtrl, 0);
        if (model_->peek(reg::kCause) != 0) write(reg::kCause, all_causes());
        ++n_pattern_addrs_;
      }
    std::printf("INFO sysside regs: %llu reset-value reads (every address but the mailbox data register, both hosts), %llu W1C and "
                "sticky-bit checks, %llu address/pattern write-read pairs against the model\n",
                (unsigned long long)n_reset_reads_, (unsigned long long)n_w1c_checks_,
                (unsigned long long)n_pattern_addrs_);
    cover(n_reset_reads_ == 62 && n_pattern_addrs_ == 96, "every register's reset value and access type");
  }

  void w1c_status() {
    // Each sticky bit: set by its event, held, cleared by a 1, kept by a 0, and kept
    // when its event comes on the edge of the clearing write.
    for (int bit = 4; bit < 8; ++bit) {
      for (int variant = 0; variant < 2; ++variant) {
        make_status_event(bit, kAnyPort);
        ticks(2);
        W1C_CHECK((read(reg::kStatus) >> bit) & 1u, "status bit %d not set by its event", bit);
        write(reg::kStatus, ~(1u << bit) & 0xFFu);  // zeros leave it
        W1C_CHECK((read(reg::kStatus) >> bit) & 1u, "status bit %d cleared by a 0", bit);
        if (variant == 0) {
          write(reg::kStatus, 1u << bit);
          W1C_CHECK(!((read(reg::kStatus) >> bit) & 1u), "status bit %d not cleared by W1C", bit);
        } else {
          // Event on the same edge as the clear: the event wins.
          w1c_status_with_event(bit);
          W1C_CHECK((read(reg::kStatus) >> bit) & 1u, "status bit %d: clear won over its event", bit);
          ++cov_set_wins_;
          write(reg::kStatus, 0xF0);
          W1C_CHECK((read(reg::kStatus) & 0xF0u) == 0, "status bits not cleared by 0xF0");
        }
      }
    }
  }

  void make_status_event(int bit, Port port) {
    (void)port;
    switch (bit) {
      case 4: d_.js_len_err = true; tick(); break;
      case 5: d_.js_overrun = true; tick(); break;
      case 6: d_.sp_frame_err = true; tick(); break;
      case 7: {
        // An SPI write committed inside a JTAG window: refused, SPI_BUSY.
        prepare_landing(kSpi, true, reg::kCtrl, 0);
        d_.js_active = true;
        jtag_.state = 5;
        tick();
        IW_CHECK(check_, !forced_req_.done, "SPI frame in a JTAG window was not refused");
        spi_.cur = nullptr;
        d_.js_active = false;
        jtag_.state = 0;
        tick();
        break;
      }
    }
  }

  void w1c_status_with_event(int bit) {
    if (bit == 7) {
      // JTAG clears SPI_BUSY on the edge that refuses an SPI frame.
      prepare_landing(kSpi, true, reg::kCtrl, 0);
      forced_ = false;
      spi_.state = 5;
      d_.js_active = true;
      d_.js_acc_valid = true;
      d_.js_acc_write = true;
      d_.js_acc_addr = reg::kStatus;
      d_.js_acc_wdata = 1u << bit;
      d_.sp_req = true;
      d_.sp_write = true;
      d_.sp_addr = reg::kCtrl;
      d_.sp_wdata = 0;
      hold_jtag_ = hold_spi_ = true;
      jtag_.state = 5;
      tick();
      hold_jtag_ = hold_spi_ = false;
      d_.js_active = false;
      jtag_.state = 0;
      spi_.state = 0;
      spi_.count = 5;
      tick();
      return;
    }
    Port port = pick(kAnyPort);
    prepare_landing(port, true, reg::kStatus, 1u << bit);
    if (bit == 4) d_.js_len_err = true;
    if (bit == 5) d_.js_overrun = true;
    if (bit == 6) d_.sp_frame_err = true;
    tick();
  }

  void w1c_cause() {
    // REQ stays set while DBGRQ is 1, whatever is written to it.
    write(reg::kCtrl, reg::kCtrlDbgrq);
    write(reg::kCause, 1u << reg::kCauseReqBit);
    W1C_CHECK((read(reg::kCause) >> reg::kCauseReqBit) & 1u, "REQ cleared while DBGRQ is 1");
    write(reg::kCtrl, 0);
    W1C_CHECK((read(reg::kCause) >> reg::kCauseReqBit) & 1u, "REQ cleared by DBGRQ = 0 alone");
    write(reg::kCause, ~(1u << reg::kCauseReqBit));  // zeros leave it
    W1C_CHECK((read(reg::kCause) >> reg::kCauseReqBit) & 1u, "REQ cleared by a 0");
    write(reg::kCause, 1u << reg::kCauseReqBit);
    W1C_CHECK(read(reg::kCause) == 0, "REQ not cleared by W1C");
    // A WP bit and a MON bit set by hits; each cleared only by its own 1.
    uint32_t target = uint32_t(rng_.bits(32)) & amask();
    arm_example(0, target);
    iw::BusPins hit{true, target, 0, 0x09, 0};
    bus_cycle(hit);
    ticks(2);
    W1C_CHECK(read(reg::kCause) == 1u, "WP0 not set by a hit");
    write(reg::kCause, all_causes() & ~1u);
    W1C_CHECK(read(reg::kCause) == 1u, "WP0 cleared by a 0");
    write(reg::kCause, 1u);
    W1C_CHECK(read(reg::kCause) == 0, "WP0 not cleared by W1C");
    // Monitor event on the edge of its clear: the event wins.
    write(reg::kCtrl, reg::kCtrlMonEn);
    bus_cycle(hit);
    ticks(2);
    W1C_CHECK(read(reg::kCause) == (1u << reg::kCauseMonLsb), "MON0 not set by a monitor hit");
    // The clear lands on edge N+1 of a cycle sampled at N.
    prepare_landing(pick(kAnyPort), true, reg::kCause, 1u << reg::kCauseMonLsb);
    forced_ = false;
    d_.bus = hit;
    bus_override_ = true;
    hold_jtag_ = hold_spi_ = true;
    tick();  // edge N samples the hitting cycle
    bus_override_ = false;
    d_.bus = iw::BusPins{false, 0, 0, 0, 0};
    forced_ = true;
    tick();  // edge N+1: the clear and the event
    hold_jtag_ = hold_spi_ = false;
    W1C_CHECK(forced_req_.done, "clear of MON0 not performed");
    W1C_CHECK(read(reg::kCause) == (1u << reg::kCauseMonLsb), "MON0: clear won over its event");
    ++cov_set_wins_;
    write(reg::kCause, all_causes());
    W1C_CHECK(read(reg::kCause) == 0, "MON0 not cleared by W1C");
    write(reg::kCtrl, 0);
    write(wp(0, reg::kCtrlValue), 0);
  }

  void w1c_mailbox() {
    chip_random_ = false;
    // H2C_OVERFLOW: a second word while the first waits; C2H_EMPTY_READ: a pop of nothing.
    write(reg::kMboxData, 0x11111111u);
    write(reg::kMboxData, 0x22222222u);
    read(reg::kMboxData);
    w1c_expect_read(reg::kMboxCtrl, reg::kMbH2cFull | reg::kMbH2cOverflow | reg::kMbC2hEmptyRead, "mailbox flags");
    write(reg::kMboxCtrl, 0x3u);  // bits 1:0 are read-only, nothing cleared
    w1c_expect_read(reg::kMboxCtrl, reg::kMbH2cFull | reg::kMbH2cOverflow | reg::kMbC2hEmptyRead,
                "mailbox flags after writing their RO bits");
    write(reg::kMboxCtrl, reg::kMbH2cOverflow);
    w1c_expect_read(reg::kMboxCtrl, reg::kMbH2cFull | reg::kMbC2hEmptyRead, "H2C_OVERFLOW cleared");
    write(reg::kMboxCtrl, reg::kMbC2hEmptyRead);
    w1c_expect_read(reg::kMboxCtrl, reg::kMbH2cFull, "C2H_EMPTY_READ cleared");
    IW_CHECK(check_, dut_->mbox_h2c_valid_o && dut_->mbox_h2c_data_o == 0x11111111u,
             "first host word not offered to the chip");
    // The chip takes it; then offers one word, which the host pops.
    d_.chip.h2c_ready = true;
    chip_hold_ = true;
    tick();
    d_.chip = iw::ChipPins{false, true, 0xC0FFEE00u};
    tick();
    d_.chip = iw::ChipPins{false, false, 0};
    chip_hold_ = false;
    w1c_expect_read(reg::kMboxCtrl, reg::kMbC2hFull, "chip word waiting, host word taken");
    w1c_expect_read(reg::kMboxData, 0xC0FFEE00u, "chip word");
    w1c_expect_read(reg::kMboxCtrl, 0, "mailbox empty");
    chip_random_ = true;
  }

  // One bus cycle sampled at the next edge, idle afterwards.
  void bus_cycle(const iw::BusPins& pins) {
    bus_override_ = true;
    d_.bus = pins;
    tick();
    d_.bus = iw::BusPins{false, 0, 0, 0, 0};
    tick();
    bus_override_ = false;
  }

  // 10,000+ bus cycles biased to hit, watchpoint 0 armed as in the specification's
  // example, other watchpoints random; every halt resumed; both hosts and noise busy.
  void test_random(bool with_resets) {
    bus_mode_ = kBusIdle;
    noise_ = true;
    chip_random_ = true;
    events_random_ = true;
    setup_random_watchpoints();
    bus_mode_ = kBusTarget;
    uint64_t next_reset = with_resets ? rng_.range(200, 2000) : ~0ull;
    uint64_t resets = 0;
    while (edge_ < cycles_) {
      if (edge_ >= next_reset) {
        // rst_ni in the middle of traffic: requests in flight, halts, mailbox words.
        assert_reset();
        ticks(rng_.range(1, 5));
        release_reset();
        ++resets;
        for (uint32_t a = 0; a < 32; ++a)
          if (a != reg::kMboxData) read(a);
        setup_random_watchpoints();
        next_reset = edge_ + rng_.range(200, 3000);
        continue;
      }
      if (dut_->break_o || dut_->monitor_irq_o) {
        if (dut_->break_o) ++n_halts_seen_;
        resume();
        continue;
      }
      uint64_t pick = rng_.range(0, 99);
      if (pick < 35) {
        ticks(rng_.range(1, 8));
      } else if (pick < 55) {
        read(uint32_t(rng_.bits(5)));
      } else if (pick < 65) {
        // Both hosts at once.
        post(false, uint32_t(rng_.bits(5)), 0, kJtag);
        post(rng_.chance(0.3), random_benign_addr(), uint32_t(rng_.bits(32)), kSpi);
        drain();
      } else if (pick < 75) {
        uint64_t m = rng_.range(0, 3);
        if (m == 0) write(reg::kMboxData, uint32_t(rng_.bits(32)));
        if (m == 1) read(reg::kMboxData);
        if (m == 2) read(reg::kMboxCtrl);
        if (m == 3) write(reg::kMboxCtrl, uint32_t(rng_.bits(4)) << 0);
      } else if (pick < 80) {
        write(reg::kStatus, uint32_t(rng_.bits(8)));
      } else if (pick < 86) {
        uint32_t c = 0;
        if (rng_.chance(0.3)) c |= reg::kCtrlDbgack;
        if (rng_.chance(0.3)) c |= reg::kCtrlIntdis;
        if (rng_.chance(0.05)) c |= reg::kCtrlDbgrq;
        if (rng_.chance(0.1)) c |= reg::kCtrlMonEn;
        if (rng_.chance(0.1)) c |= reg::kCtrlDisable;
        if (rng_.chance(0.2)) c |= reg::kCtrlSbz;
        write(reg::kCtrl, c);
      } else if (pick < 92) {
        if (cfg_.num_wp > 1) {
          int n = int(rng_.range(1, cfg_.num_wp - 1));
          write(wp(n, int(rng_.range(0, 7))), random_wp_value());
        }
      } else if (pick < 94) {
        // Move watchpoint 0's address, to a new target.
        uint32_t t = uint32_t(rng_.bits(32)) & amask();
        targets_[0] = t;
        write(wp(0, reg::kAddrValue), t);
      } else {
        write(reg::kCause, uint32_t(rng_.bits(11)));
      }
    }
    bus_mode_ = kBusIdle;
    if (dut_->break_o || dut_->monitor_irq_o) resume();
    if (with_resets) {
      std::printf("MEASURE resets=%llu\n", (unsigned long long)resets);
      cover(resets >= 2, "rst_ni asserted mid-traffic twice");
    }
    std::printf("MEASURE halts_seen=%llu spi_retries=%llu\n", (unsigned long long)n_halts_seen_,
                (unsigned long long)spi_.retries);
    if (commit_wait_max_ > 1) {
      std::printf("INFO sysside random: %llu SPI frames with 3 or more clocks of CS_n high before "
                  "the commit\n",
                  (unsigned long long)n_late_commits_);
      cover(n_late_commits_ > 0, "late SPI commit");
    }
    uint64_t min_halts = cycles_ >= 10000 ? 20 : 5;
    IW_CHECK(check_, halts_measured_ >= min_halts,
             "cover point not reached: %llu watchpoint halts measured, %llu required",
             (unsigned long long)halts_measured_, (unsigned long long)min_halts);
    cover(n_refused_ > 0, "an SPI frame refused");
  }

  uint32_t random_benign_addr() {
    static const uint32_t kAddrs[] = {reg::kStatus, reg::kHitCtrl, reg::kHitAddr, reg::kHitData, reg::kMboxCtrl,
                                      reg::kIdent, 0x1E};
    return kAddrs[rng_.range(0, sizeof kAddrs / sizeof kAddrs[0] - 1)];
  }

  uint32_t random_wp_value() {
    switch (rng_.range(0, 3)) {
      case 0: return 0;
      case 1: return 0xFFFFFFFFu;
      case 2: return targets_.empty() ? 0u : targets_[0];
      default: return uint32_t(rng_.bits(32));
    }
  }

  void setup_random_watchpoints() {
    targets_.assign(1, uint32_t(rng_.bits(32)) & amask());
    write(reg::kCtrl, 0);
    write(reg::kCause, all_causes());
    arm_example(0, targets_[0]);
    for (int n = 1; n < cfg_.num_wp; ++n) {
      uint32_t t = uint32_t(rng_.bits(32)) & amask();
      targets_.push_back(t);
      write(wp(n, reg::kAddrValue), t);
      write(wp(n, reg::kAddrMask), rng_.chance(0.5) ? 0u : uint32_t(rng_.bits(32)) & 0x0F0Fu);
      write(wp(n, reg::kDataMask), rng_.chance(0.7) ? 0xFFFFFFFFu : ~(1u << rng_.range(0, 31)));
      write(wp(n, reg::kDataValue), uint32_t(rng_.bits(32)));
      write(wp(n, reg::kCtrlMask), rng_.chance(0.5) ? 0x3Fu : uint32_t(rng_.bits(8)));
      write(wp(n, reg::kCtrlValue), 0x100u | uint32_t(rng_.bits(8)));
    }
  }

  void test_init() {
    // Power-on reset after random state and random clocked inputs: every register at
    // its reset value, the pins quiet, then traffic.
    for (uint32_t a = 0; a < 32; ++a) {
      uint32_t expect = 0;
      if (a == reg::kStatus) expect = reg::kStatIfen;
      if (a == reg::kIdent) expect = ident();
      expect_read(a, expect, "reset value after random start");
      ++n_reset_reads_;
    }
    cycles_ = std::min<uint64_t>(cycles_, 3000);
    test_random(false);
  }

  // A watchpoint write landing on the edge that samples a matching cycle is seen; one
  // landing an edge later is not (the compare used the old value).
  void test_landing() {
    bus_mode_ = kBusIdle;
    chip_random_ = true;
    uint64_t reps = args_.num("reps", 40);
    for (uint64_t r = 0; r < reps; ++r) {
      for (int variant = 0; variant < 8; ++variant) {
        Port port = pick(kAnyPort);
        uint32_t a_old = uint32_t(rng_.bits(32)) & amask();
        uint32_t a_new = a_old ^ (uint32_t(rng_.bits(32)) & amask());
        if (a_new == a_old) a_new = a_old ^ 1u;
        // Variants 6 and 7: the bus shows a mix of the old and new address, which
        // matches neither, while the write lands on its sampling edge (6) or one edge
        // later (7). A compare of a half-written register would hit.
        const bool mix = variant >= 6;
        uint32_t a_mix = a_old;
        if (mix) {
          if (__builtin_popcount(a_new ^ a_old) < 2) a_new = a_old ^ 0x3u;
          uint32_t diff = a_new ^ a_old;
          uint32_t part = 0;
          while (part == 0 || part == diff) part = diff & uint32_t(rng_.bits(32));
          a_mix = a_old ^ part;
        }
        // Watchpoint 0 on a_old, every other field ignored.
        write(reg::kCtrl, 0);
        write(wp(0, reg::kCtrlValue), 0);
        write(wp(0, reg::kAddrValue), a_old);
        write(wp(0, reg::kAddrMask), 0);
        write(wp(0, reg::kDataMask), 0xFFFFFFFFu);
        write(wp(0, reg::kCtrlMask), 0xFF);
        write(wp(0, reg::kCtrlValue), 0x100);
        ticks(2);
        bool new_cycle = variant == 0 || variant == 2;  // the bus shows a_new
        bool same_edge = variant == 0 || variant == 3 || variant == 6;  // lands on the sampling edge
        iw::BusPins cyc{true, mix ? a_mix : new_cycle ? a_new : a_old, uint32_t(rng_.bits(32)),
                        uint32_t(rng_.bits(5)), uint32_t(rng_.bits(3))};
        bool expect_halt = false;
        if (variant < 4 || mix) {
          if (same_edge) {
            land(port, true, wp(0, reg::kAddrValue), a_new, &cyc);
          } else {
            // The cycle is sampled at N inside the window or frame; the write lands at N+1.
            prepare_landing(port, true, wp(0, reg::kAddrValue), a_new);
            forced_ = false;
            hold_jtag_ = hold_spi_ = true;
            bus_override_ = true;
            d_.bus = cyc;
            if (port == kJtag) d_.js_active = true;
            tick();
            bus_override_ = false;
            d_.bus = iw::BusPins{false, 0, 0, 0, 0};
            forced_ = true;
            tick();
            hold_jtag_ = hold_spi_ = false;
            IW_CHECK(check_, forced_req_.done, "late write not performed");
          }
          // Same edge: new value compared. One edge later: old value compared. A mix
          // matches neither.
          expect_halt = mix ? false : same_edge ? new_cycle : !new_cycle;
          if (!mix && same_edge && new_cycle) ++cov_same_edge_seen_;
          if (!mix && !same_edge && !new_cycle) ++cov_late_old_seen_;
          if (mix) {
            // The bus keeps running the mixed address for a few more cycles: the new
            // value, wholly in place, never matches it either.
            bus_override_ = true;
            d_.bus = cyc;
            ticks(2);
            d_.bus = iw::BusPins{false, 0, 0, 0, 0};
            bus_override_ = false;
            ++(same_edge ? cov_mix_same_edge_ : cov_mix_late_);
          }
        } else {
          // ENABLE (variant 4) or DISABLE (variant 5) written on the sampling edge.
          iw::BusPins on{true, a_old, 0, 0, 0};
          if (variant == 4) {
            write(wp(0, reg::kCtrlValue), 0);
            land(port, true, wp(0, reg::kCtrlValue), 0x100, &on);
            expect_halt = true;
          } else {
            land(port, true, reg::kCtrl, reg::kCtrlDisable, &on);
            expect_halt = false;
          }
        }
        tick();  // edge N+1 (or N+2 for the late write)
        char what[96];
        std::snprintf(what, sizeof what, "landing variant %d via %s", variant, kPortNames[port]);
        bool halted_now = dut_->break_o;
        IW_CHECK(check_, halted_now == expect_halt, "%s: break_o %d, expected %d", what, halted_now, expect_halt);
        ticks(2);
        if (dut_->break_o) resume();
      }
    }
    std::printf("INFO sysside landing: %llu same-edge writes seen by the compare, %llu one edge late "
                "(old value compared), %llu old/new mixes on the bus with the write on the sampling "
                "edge, %llu with it one edge late, none hitting\n",
                (unsigned long long)cov_same_edge_seen_, (unsigned long long)cov_late_old_seen_,
                (unsigned long long)cov_mix_same_edge_, (unsigned long long)cov_mix_late_);
    cover(cov_same_edge_seen_ > 0, "write_hit_same_edge");
    cover(cov_late_old_seen_ > 0, "write one edge late, old value compared");
    cover(cov_mix_same_edge_ > 0 && cov_mix_late_ > 0, "mix_would_hit");
  }

  // Release 2.0 registers landing on exact edges against a matching cycle sampled at N:
  // a PASS write at N (the new count is compared) and at N+1 (the written count is
  // loaded, the decrement of that edge is lost, the fire decided by the old ZERO); a
  // write of the chain source's control value on the edge it fires (the latch stays
  // clear); ADDR_MODE and ACTION written at N (new compared) and at N+1 (old compared).
  // Watchpoint 1 is the chain source (trigger only) on address A; watchpoint 0 watches
  // B with CHAIN compared (halting) or A itself.
  void test_land2() {
    bus_mode_ = kBusIdle;
    chip_random_ = true;
    uint64_t reps = args_.num("reps", 20);
    uint64_t cov_pass_n = 0, cov_pass_n1 = 0, cov_chain = 0, cov_field_n = 0, cov_field_n1 = 0;
    for (uint64_t r = 0; r < reps; ++r) {
      Port port = pick(kAnyPort);
      const uint32_t a = uint32_t(rng_.bits(32)) & amask(), b = a ^ 0x4u;
      const iw::BusPins at_a{true, a, 0, 0x09, 0};
      write(reg::kCtrl, 0);
      write(reg::kCause, all_causes());
      for (int n = 0; n < cfg_.num_wp; ++n) write(wp(n, reg::kCtrlValue), 0);
      // Watchpoint 0 on A, trigger only, PASS p: the write of PASS k lands at N or N+1.
      const uint32_t p = uint32_t(rng_.range(1, 3)), k = uint32_t(rng_.range(0, 3));
      write(wp(0, reg::kAddrValue), a);
      write(wp(0, reg::kAddrMask), 0);
      write(wp(0, reg::kDataMask), 0xFFFFFFFFu);
      write(wp(0, reg::kCtrlMask), 0xFF);
      write(wp(0, reg::kCtrlValue), reg::kWpcEnable | reg::action(reg::kActTrigger));
      for (int late = 0; late < 2; ++late) {
        write(wp(0, reg::kPass), p);
        if (!late) {
          land(port, true, wp(0, reg::kPass), k, &at_a);
        } else {
          land_late(port, wp(0, reg::kPass), k, at_a);
        }
        if (!late) tick();  // to N+1
        // Sampled at N, compared at N+1: with the write at N the count k is compared
        // (fires if k = 0, else k-1 after); at N+1 the old count p > 0 is compared (no
        // fire) and k is loaded whole.
        bool fired = dut_->trig_o & 1u;
        uint32_t left = read(wp(0, reg::kPass), port);
        bool want_fire = !late && k == 0;
        uint32_t want_left = late ? k : (k == 0 ? 0 : k - 1);
        IW_CHECK(check_, fired == want_fire && left == want_left,
                 "PASS %u written at %s over PASS %u: fire %d, %u left; expected %d, %u", k, late ? "N+1" : "N", p,
                 fired, left, want_fire, want_left);
        if (fired == want_fire && left == want_left) ++(late ? cov_pass_n1 : cov_pass_n);
      }
      if (cfg_.num_wp >= 2) {
        // The chain source's control value written on the edge it fires.
        write(wp(0, reg::kCtrlValue), 0);
        write(wp(0, reg::kPass), 0);
        write(wp(1, reg::kAddrValue), a);
        write(wp(1, reg::kAddrMask), 0);
        write(wp(1, reg::kDataMask), 0xFFFFFFFFu);
        write(wp(1, reg::kCtrlMask), 0xFF);
        write(wp(1, reg::kCtrlValue), 0x1100);
        write(wp(0, reg::kAddrValue), b);
        write(wp(0, reg::kCtrlMask), 0xBF);
        write(wp(0, reg::kCtrlValue), 0x140);
        land_late(port, wp(1, reg::kCtrlValue), 0x1100, at_a);
        IW_CHECK(check_, (dut_->trig_o & 2u) && !model_->chain_latch(1),
                 "control write on the fire edge: trig 0x%x, model latch %d", dut_->trig_o, model_->chain_latch(1));
        ticks(2);
        bus_cycle(iw::BusPins{true, b, 0, 0x09, 0});
        IW_CHECK(check_, !dut_->break_o, "B halted after the chain source's control write on its fire edge");
        if (!dut_->break_o) ++cov_chain;
        if (dut_->break_o) resume();
        write(wp(1, reg::kCtrlValue), 0);
      }
      // ADDR_MODE and ACTION: old = equality, trigger only (matches A); new = not-equal,
      // halt (no match). A mix (new ACTION, old ADDR_MODE) would halt.
      write(wp(0, reg::kAddrValue), a);
      write(wp(0, reg::kCtrlMask), 0xFF);
      write(wp(0, reg::kPass), 0);
      const uint32_t old_cv = reg::kWpcEnable | reg::action(reg::kActTrigger);
      const uint32_t new_cv = reg::kWpcEnable | reg::action(reg::kActHalt) | reg::addr_mode(reg::kModeNe);
      for (int late = 0; late < 2; ++late) {
        write(wp(0, reg::kCtrlValue), old_cv);
        if (!late) land(port, true, wp(0, reg::kCtrlValue), new_cv, &at_a);
        else land_late(port, wp(0, reg::kCtrlValue), new_cv, at_a);
        if (!late) tick();
        bool fired = dut_->trig_o & 1u;
        IW_CHECK(check_, !dut_->break_o && fired == (late != 0),
                 "ADDR_MODE/ACTION written at %s: halt %d trig %d, expected 0 %d", late ? "N+1" : "N", dut_->break_o,
                 fired, late);
        if (!dut_->break_o && fired == (late != 0)) ++(late ? cov_field_n1 : cov_field_n);
        if (dut_->break_o) resume();
      }
    }
    std::printf("INFO sysside land2: PASS written at N %llu, at N+1 %llu; chain source's control written on "
                "its fire edge %llu; ADDR_MODE/ACTION written at N %llu, at N+1 %llu\n",
                (unsigned long long)cov_pass_n, (unsigned long long)cov_pass_n1, (unsigned long long)cov_chain,
                (unsigned long long)cov_field_n, (unsigned long long)cov_field_n1);
    std::printf("INFO cover pass_write_same_edge=%llu\n", (unsigned long long)std::min(cov_pass_n, cov_pass_n1));
    cover(cov_pass_n > 0 && cov_pass_n1 > 0 && cov_field_n > 0 && cov_field_n1 > 0, "2.0 landings at N and N+1");
    if (cfg_.num_wp >= 2) cover(cov_chain > 0, "chain source's control written on its fire edge");
  }

  // The cycle `bus` is sampled at N with the window or frame open; the write lands at
  // N+1, the edge that ends that cycle's compare. Returns after N+1.
  void land_late(Port port, uint32_t addr, uint32_t wdata, const iw::BusPins& bus) {
    prepare_landing(port, true, addr, wdata);
    forced_ = false;
    hold_jtag_ = hold_spi_ = true;
    bus_override_ = true;
    d_.bus = bus;
    if (port == kJtag) d_.js_active = true;
    tick();
    bus_override_ = false;
    d_.bus = iw::BusPins{false, 0, 0, 0, 0};
    forced_ = true;
    tick();
    hold_jtag_ = hold_spi_ = false;
    IW_CHECK(check_, forced_req_.done, "late write not performed");
  }

  // DBGRQ: REQ on the edge the control write lands, in either mode; REQ held while
  // DBGRQ is 1; resume by DBGRQ = 0 then W1C; nothing captured.
  void test_dbgrq() {
    bus_mode_ = kBusRandom;
    chip_random_ = true;
    noise_ = true;
    uint64_t reps = args_.num("reps", 30);
    uint32_t target = uint32_t(rng_.bits(32)) & amask();
    targets_.assign(1, target);
    for (uint64_t r = 0; r < reps; ++r) {
      bool mon = r & 1;
      bool armed = r & 2;
      write(reg::kCtrl, mon ? reg::kCtrlMonEn : 0);
      if (armed) arm_example(0, target);
      else write(wp(0, reg::kCtrlValue), 0);
      bus_mode_ = armed ? kBusIdle : kBusRandom;
      Port port = pick(kAnyPort);
      uint32_t ctrl = (mon ? reg::kCtrlMonEn : 0) | reg::kCtrlDbgrq;
      uint64_t n = land(port, true, reg::kCtrl, ctrl);
      IW_CHECK(check_, dut_->break_o && dut_->dbgack_o && dut_->intdis_o && dut_->freeze_o,
               "DBGRQ landing at edge %llu: break %d dbgack %d intdis %d freeze %d right after it",
               (unsigned long long)n, dut_->break_o, dut_->dbgack_o, dut_->intdis_o, dut_->freeze_o);
      expect_read(reg::kCause, 1u << reg::kCauseReqBit, "REQ after DBGRQ");
      expect_read(reg::kHitCtrl, 0, "no capture for a DBGRQ halt");
      if (armed) {
        // Matching cycles while halted: ignored, nothing captured.
        for (int i = 0; i < 4; ++i) bus_cycle(iw::BusPins{true, target, 0, 0x09, 0});
        expect_read(reg::kCause, 1u << reg::kCauseReqBit, "hits ignored while halted by DBGRQ");
        expect_read(reg::kHitCtrl, 0, "no capture while halted by DBGRQ");
      }
      uint32_t st = read(reg::kStatus);  // sticky bits 7:4 may be set by the noise
      IW_CHECK(check_, (st & 0xFu) == (reg::kStatDbgack | reg::kStatDbgrq | reg::kStatHalted),
               "status while halted by DBGRQ: 0x%02x", st);
      write(reg::kCause, 1u << reg::kCauseReqBit);
      IW_CHECK(check_, dut_->break_o, "REQ cleared while DBGRQ is 1");
      write(reg::kCtrl, ctrl & ~reg::kCtrlDbgrq);
      IW_CHECK(check_, dut_->break_o, "break fell on DBGRQ = 0 before the cause was cleared");
      uint64_t e = land(pick(kAnyPort), true, reg::kCause, 1u << reg::kCauseReqBit);
      IW_CHECK(check_, !dut_->break_o && !dut_->dbgack_o && !dut_->freeze_o,
               "resume at edge %llu: break %d dbgack %d freeze %d right after the cause cleared",
               (unsigned long long)e, dut_->break_o, dut_->dbgack_o, dut_->freeze_o);
      // DBGACK and INTDIS alone drive their pins without a halt.
      write(reg::kCtrl, reg::kCtrlDbgack | reg::kCtrlIntdis);
      IW_CHECK(check_, dut_->dbgack_o && dut_->intdis_o && !dut_->break_o, "DBGACK/INTDIS bits without a halt");
      IW_CHECK(check_, (read(reg::kStatus) & 0xFu) == reg::kStatDbgack, "status with DBGACK and INTDIS set");
      write(reg::kCtrl, 0);
      ++cov_dbgrq_;
    }
    cover(cov_dbgrq_ > 0, "DBGRQ halt and resume");
  }

  // Monitor mode: MON bits, freeze and IRQ, no halt; capture held across a second
  // event; release by clearing the MON bits.
  void test_monitor() {
    bus_mode_ = kBusIdle;
    chip_random_ = true;
    uint64_t reps = args_.num("reps", 30);
    for (uint64_t r = 0; r < reps; ++r) {
      uint32_t t0 = uint32_t(rng_.bits(32)) & amask();
      uint32_t t1 = t0 ^ 0x10u;
      write(reg::kCtrl, reg::kCtrlMonEn);
      arm_example(0, t0);
      if (cfg_.num_wp > 1) arm_example(1, t1);
      iw::BusPins c0{true, t0, uint32_t(rng_.bits(32)), 0x09u | (uint32_t(rng_.bits(5)) & 0x16u),
                     uint32_t(rng_.bits(3))};
      bus_override_ = true;
      d_.bus = c0;
      tick();  // sampled at N
      d_.bus = iw::BusPins{false, 0, 0, 0, 0};
      tick();  // N+1
      bus_override_ = false;
      expect_pins(false, true, true, "monitor hit at N+1");
      expect_read(reg::kCause, 1u << reg::kCauseMonLsb, "MON0 after a monitor hit");
      uint32_t cap = (1u << reg::kHitValidBit) | (1u << reg::kHitWpLsb) | ((c0.ext & wpmask()) << 8) | c0.ctrl;
      expect_read(reg::kHitCtrl, cap, "capture of the monitor hit");
      expect_read(reg::kHitAddr, t0, "captured address");
      expect_read(reg::kHitData, c0.data & dmask(), "captured data");
      // A second event: recorded as MONn, capture held.
      iw::BusPins c1{true, cfg_.num_wp > 1 ? t1 : t0, uint32_t(rng_.bits(32)), 0x09, 0};
      bus_cycle(c1);
      ticks(1);
      uint32_t mon_expect = (cfg_.num_wp > 1 ? 3u : 1u) << reg::kCauseMonLsb;
      expect_read(reg::kCause, mon_expect, "MON bits after a second monitor hit");
      expect_read(reg::kHitCtrl, cap, "capture held across a second event");
      expect_read(reg::kHitAddr, t0, "captured address held");
      ++cov_capture_held_;
      // Clear one MON bit: freeze stays while another is set.
      if (cfg_.num_wp > 1) {
        write(reg::kCause, 1u << reg::kCauseMonLsb);
        expect_pins(false, true, true, "one MON bit still set");
        expect_read(reg::kHitCtrl, cap, "capture held while a MON bit is set");
      }
      uint64_t e = land(pick(kAnyPort), true, reg::kCause, wpmask() << reg::kCauseMonLsb);
      IW_CHECK(check_, !dut_->freeze_o && !dut_->monitor_irq_o, "MON bits cleared at edge %llu: freeze %d irq %d",
               (unsigned long long)e, dut_->freeze_o, dut_->monitor_irq_o);
      expect_read(reg::kHitCtrl, cap & ~(1u << reg::kHitValidBit), "capture VALID released");
      ++cov_monitor_;
      // Random monitor traffic for a while.
      bus_mode_ = kBusTarget;
      targets_.assign(1, t0);
      if (cfg_.num_wp > 1) targets_.push_back(t1);
      for (int i = 0; i < 40; ++i) {
        if (rng_.chance(0.3)) write(reg::kCause, uint32_t(rng_.bits(11)));
        else ticks(rng_.range(1, 6));
      }
      bus_mode_ = kBusIdle;
      ticks(2);
      write(reg::kCause, all_causes());
    }
    std::printf("INFO sysside monitor: %llu monitor events, %llu events with the capture held\n",
                (unsigned long long)cov_monitor_, (unsigned long long)cov_capture_held_);
    cover(cov_monitor_ > 0, "monitor_event");
    cover(cov_capture_held_ > 0, "capture_held");
  }

  // Halt-mode capture: loaded by the first event, held across a second (monitor event
  // first, then a halt), released when every cause and MON bit is clear, reloaded.
  void test_capture() {
    bus_mode_ = kBusIdle;
    chip_random_ = true;
    uint64_t reps = args_.num("reps", 30);
    for (uint64_t r = 0; r < reps; ++r) {
      uint32_t t0 = uint32_t(rng_.bits(32)) & amask();
      write(reg::kCtrl, reg::kCtrlMonEn);
      arm_example(0, t0);
      if (cfg_.num_wp > 1) {
        // Watchpoint n on the same address, hitting the same cycle.
        for (int n = 1; n < cfg_.num_wp; ++n) arm_example(n, t0);
      }
      iw::BusPins c0{true, t0, uint32_t(rng_.bits(32)), 0x09, uint32_t(rng_.bits(3))};
      bus_cycle(c0);
      uint32_t cap = (1u << reg::kHitValidBit) | (wpmask() << reg::kHitWpLsb) | ((c0.ext & wpmask()) << 8) | 0x09u;
      expect_read(reg::kHitCtrl, cap, "capture of a monitor hit by every watchpoint");
      write(reg::kCtrl, 0);  // halt mode, MON bits still set
      iw::BusPins c1{true, t0, uint32_t(rng_.bits(32)), 0x0B, 0};
      bus_cycle(c1);
      IW_CHECK(check_, dut_->break_o, "hit in halt mode did not halt");
      expect_read(reg::kCause, wpmask() | (wpmask() << reg::kCauseMonLsb), "WP and MON bits");
      expect_read(reg::kHitCtrl, cap, "capture held across a halt");
      expect_read(reg::kHitData, c0.data & dmask(), "captured data held across a halt");
      ++cov_capture_held_;
      // Clear the WP bits only: MON bits still hold the capture.
      write(reg::kCause, wpmask());
      IW_CHECK(check_, !dut_->break_o && dut_->freeze_o, "after WP bits cleared: break %d freeze %d",
               dut_->break_o, dut_->freeze_o);
      expect_read(reg::kHitCtrl, cap, "capture held while MON bits set");
      write(reg::kCause, wpmask() << reg::kCauseMonLsb);
      expect_read(reg::kHitCtrl, cap & ~(1u << reg::kHitValidBit), "capture released");
      // The next event loads a new capture.
      iw::BusPins c2{true, t0, uint32_t(rng_.bits(32)), 0x19, uint32_t(rng_.bits(3))};
      bus_cycle(c2);
      uint32_t cap2 = (1u << reg::kHitValidBit) | (wpmask() << reg::kHitWpLsb) | ((c2.ext & wpmask()) << 8) | 0x19u;
      expect_read(reg::kHitCtrl, cap2, "capture reloaded after release");
      expect_read(reg::kHitData, c2.data & dmask(), "captured data reloaded");
      // While halted, a hit in the next cycle is not recorded.
      resume();
      write(reg::kCause, all_causes());
      ++cov_capture_;
    }
    cover(cov_capture_ > 0, "capture loaded, held and released");
  }

  // Host arbitration: an SPI frame whose CS_n-low period overlapped a JTAG window, or
  // whose commit falls in one, is refused; otherwise granted. Each case runs a frame of
  // `frame` clocks with CS_n low, a gap, and the commit, with the JTAG window placed
  // in clocks [w_from, w_to) counted from the frame's first clock.
  struct ArbCase {
    const char* name;
    int w_from, w_to;  // window clocks relative to the frame start; w_from == w_to: none
    bool expect_refuse;
    int gap = 1;  // clocks with CS_n high before the commit clock
  };

  void arb_frame(const ArbCase& c, bool jtag_access_at_commit) {
    drain();
    while (jtag_.state != 0 || spi_.state != 0 || d_.js_active || d_.sp_frame_active) tick();
    hold_jtag_ = hold_spi_ = true;
    const int frame = 12, gap = c.gap;
    const int commit = frame + gap;  // clock index of the commit
    uint32_t wdata = uint32_t(rng_.bits(32));
    bool granted = false, refused = false;
    for (int i = std::min(0, c.w_from); i <= std::max(commit, c.w_to); ++i) {
      d_.js_active = i >= c.w_from && i < c.w_to;
      d_.sp_frame_active = i >= 0 && i < frame;
      if (i == commit) {
        d_.sp_req = true;
        d_.sp_write = true;
        d_.sp_addr = reg::kMboxData;  // a write that leaves a visible trace
        d_.sp_wdata = wdata;
        if (jtag_access_at_commit) {
          d_.js_active = true;
          d_.js_acc_valid = true;
          d_.js_acc_write = false;
          d_.js_acc_addr = reg::kStatus;
        }
      }
      apply();
      dut_->eval();
      if (i == commit) {
        granted = dut_->ha_spi_grant_o;
        refused = dut_->ha_spi_refuse_o;
      }
      tick();
    }
    d_.js_active = false;
    hold_jtag_ = hold_spi_ = false;
    if (gap > 1) ++cov_arb_delayed_;
    std::printf("ARB case '%s': refuse %d grant %d, expected refuse %d: %s\n", c.name, refused, granted,
                c.expect_refuse, refused == c.expect_refuse && granted == !c.expect_refuse ? "ok" : "MISMATCH");
    IW_CHECK(check_, refused == c.expect_refuse && granted == !c.expect_refuse,
             "arbitration case '%s' (window clocks %d..%d, frame 0..%d, commit %d): refuse %d grant %d, "
             "expected refuse %d",
             c.name, c.w_from, c.w_to - 1, frame - 1, commit, refused, granted, c.expect_refuse);
    ticks(4);
    // Each case starts from reset, so that one disagreement does not carry into the next.
    assert_reset();
    ticks(2);
    release_reset();
  }

  void test_arb() {
    bus_mode_ = kBusRandom;
    chip_random_ = false;
    const ArbCase cases[] = {
        {"no window", 0, 0, false},
        {"window ends before the frame", -10, -2, false},
        {"window ends on the clock before the frame", -6, 0, false},
        {"frame starts inside the window, window closes before commit", -4, 3, true},
        {"window inside the CS_n-low period", 3, 8, true},
        {"window over the last CS_n-low clock", 8, 12, true},
        {"window over the commit", 11, 20, true},
        {"window opens on the commit clock", 13, 20, true},
        {"window opens after the commit", 14, 20, false},
        // The commit after several clocks with CS_n high: the CS_n-low overlap is held.
        {"window over the last CS_n-low clock, late commit (gap 5)", 8, 12, true, 5},
        {"frame starts inside the window, late commit (gap 4)", -4, 2, true, 4},
        {"window only between CS_n high and a late commit (gap 6)", 13, 16, false, 6},
        {"window opens on a late commit clock (gap 4)", 16, 20, true, 4},
        {"window ends on the clock before a late commit (gap 3)", 12, 15, false, 3},
        {"window opens after a late commit (gap 3)", 16, 20, false, 3},
    };
    uint64_t reps = args_.num("reps", 4);
    for (uint64_t r = 0; r < reps; ++r) {
      for (const ArbCase& c : cases) arb_frame(c, false);
      // A JTAG access on the commit clock proceeds; the SPI frame is refused.
      arb_frame(ArbCase{"JTAG access on the commit clock", 13, 14, true}, true);
      // A dropped (bad) frame that overlapped a window leaves no memory for the next.
      drain();
      hold_jtag_ = hold_spi_ = true;
      for (int i = 0; i < 14; ++i) {
        d_.js_active = i >= 2 && i < 6;
        d_.sp_frame_active = i < 12;
        if (i == 13) d_.sp_frame_err = true;
        tick();
      }
      d_.js_active = false;
      hold_jtag_ = hold_spi_ = false;
      ticks(6);
      arb_frame(ArbCase{"clean frame after a dropped overlapped frame", 0, 0, false}, false);
      // The same with the next frame's commit late, and its own window only in the
      // clocks before that commit.
      drain();
      hold_jtag_ = hold_spi_ = true;
      for (int i = 0; i < 14; ++i) {
        d_.js_active = i >= 2 && i < 6;
        d_.sp_frame_active = i < 12;
        if (i == 13) d_.sp_frame_err = true;
        tick();
      }
      d_.js_active = false;
      hold_jtag_ = hold_spi_ = false;
      ticks(6);
      arb_frame(ArbCase{"late commit after a dropped overlapped frame", 13, 15, false, 5}, false);
    }
    std::printf("INFO sysside arb: %llu cases with 3 to 6 clocks of CS_n high before the commit\n",
                (unsigned long long)cov_arb_delayed_);
    cover(cov_arb_delayed_ > 0, "delayed commit");
  }

  // ---------------------------------------------------------------- state
  enum BusMode { kBusIdle, kBusRandom, kBusTarget };

  iw::Args args_;
  iw::Rng rng_;
  iw::Checker check_;
  iw::Scheduler sched_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_sysside> dut_;
  iw::ModelConfig cfg_;
  std::unique_ptr<iw::Model> model_;
  std::unique_ptr<iw::Watchdog> dog_;
  bool dog_expired_ = false;
  uint64_t cycles_ = 0;
  bool trace_ = false;
  bool overlap_ = false;  // JTAG windows may overlap SPI frames' CS_n-low period
  uint64_t commit_wait_max_ = 1;
  uint64_t n_late_commits_ = 0;

 public:
  Drive d_;
  iw::AuxCompanion aux_pins_;
  bool in_reset_ = true;
  bool prev_frame_active_ = false, frame_overlap_ = false;
  Agent jtag_, spi_;
  std::deque<Request> posted_;
  bool noise_ = false, chip_random_ = false, events_random_ = false, bus_override_ = false, chip_hold_ = false;
  bool hold_jtag_ = false, hold_spi_ = false;
  BusMode bus_mode_ = kBusIdle;
  std::vector<uint32_t> targets_;
  bool forced_ = false;
  Port forced_port_ = kJtag;
  Request forced_req_{false, 0, 0};
  uint64_t edge_ = 0, last_edge_ = 0;
  uint64_t n_access_ = 0, n_reads_ = 0, n_refused_ = 0, n_halts_seen_ = 0;
  bool prev_break_ = false, have_first_hit_ = false;
  uint64_t first_hit_edge_ = 0, lat_min_ = ~0ull, lat_max_ = 0, halts_measured_ = 0;
  uint64_t cov_set_wins_ = 0, cov_same_edge_seen_ = 0, cov_late_old_seen_ = 0, cov_dbgrq_ = 0;
  uint64_t cov_monitor_ = 0, cov_capture_held_ = 0, cov_capture_ = 0;
  uint64_t cov_mix_same_edge_ = 0, cov_mix_late_ = 0, cov_arb_delayed_ = 0;
  uint64_t n_reset_reads_ = 0, n_w1c_checks_ = 0, n_pattern_addrs_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  try {
    return bench.run();
  } catch (const std::exception& e) {
    std::printf("ERROR aborted: %s\n", e.what());
    std::printf("FAIL sysside: aborted\n");
    return 1;
  }
}
