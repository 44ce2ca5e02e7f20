// Shared testbench pieces: run arguments, random numbers, checks with a verdict,
// a cycle watchdog, a picosecond scheduler for free-running or gated clocks, and
// one-shot timers built on it.
#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

namespace iw {

// Run arguments in the simulator's own "+name=value" form; "+name" alone is "1".
class Args {
 public:
  Args(int argc, char** argv) {
    for (int i = 1; i < argc; ++i) {
      std::string arg = argv[i];
      if (arg.size() < 2 || arg[0] != '+' || arg.rfind("+verilator", 0) == 0) continue;
      size_t eq = arg.find('=');
      if (eq == std::string::npos) values_[arg.substr(1)] = "1";
      else values_[arg.substr(1, eq - 1)] = arg.substr(eq + 1);
    }
  }
  bool has(const std::string& name) const { return values_.count(name) != 0; }
  uint64_t num(const std::string& name, uint64_t fallback) const {
    auto it = values_.find(name);
    return it == values_.end() ? fallback : std::strtoull(it->second.c_str(), nullptr, 0);
  }
  double real(const std::string& name, double fallback) const {
    auto it = values_.find(name);
    return it == values_.end() ? fallback : std::strtod(it->second.c_str(), nullptr);
  }
  std::string str(const std::string& name, const std::string& fallback) const {
    auto it = values_.find(name);
    return it == values_.end() ? fallback : it->second;
  }

 private:
  std::map<std::string, std::string> values_;
};

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t bits(unsigned width) {
    uint64_t value = engine_();
    return width >= 64 ? value : value & ((uint64_t{1} << width) - 1);
  }
  uint64_t range(uint64_t lo, uint64_t hi) {  // inclusive
    return lo + engine_() % (hi - lo + 1);
  }
  bool chance(double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(engine_) < probability;
  }

 private:
  std::mt19937_64 engine_;
};

// Counts failed checks; the first few are printed with the simulation time.
class Checker {
 public:
  explicit Checker(std::string name) : name_(std::move(name)) {}
  void set_time(uint64_t now_ps) { now_ps_ = now_ps; }
  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    ++errors_;
    if (errors_ > kPrintLimit) return;
    char text[512];
    va_list ap;
    va_start(ap, fmt);
    std::vsnprintf(text, sizeof text, fmt, ap);
    va_end(ap);
    std::printf("ERROR %s @%llu ps: %s\n", name_.c_str(), (unsigned long long)now_ps_, text);
  }
  void check(bool condition, const char* what) {
    ++checks_;
    if (!condition) fail("%s", what);
  }
  void count_check() { ++checks_; }
  uint64_t errors() const { return errors_; }
  uint64_t checks() const { return checks_; }
  // Prints the verdict line and returns the process exit code. A run that made no
  // checks has shown nothing and fails.
  int finish() const {
    bool pass = errors_ == 0 && checks_ > 0;
    std::printf("%s %s: %llu checks, %llu errors\n", pass ? "PASS" : "FAIL", name_.c_str(),
                (unsigned long long)checks_, (unsigned long long)errors_);
    return pass ? 0 : 1;
  }

 private:
  static constexpr uint64_t kPrintLimit = 20;
  std::string name_;
  uint64_t now_ps_ = 0;
  uint64_t errors_ = 0;
  uint64_t checks_ = 0;
};

#define IW_CHECK(checker, cond, ...)   \
  do {                                 \
    (checker).count_check();           \
    if (!(cond)) (checker).fail(__VA_ARGS__); \
  } while (0)

// Fails the run once a bound of cycles is passed: a hung handshake ends as a failure.
class Watchdog {
 public:
  Watchdog(Checker& checker, uint64_t limit) : checker_(checker), limit_(limit) {}
  bool tick() {
    if (++count_ == limit_) checker_.fail("watchdog: %llu cycles passed", (unsigned long long)limit_);
    return count_ < limit_;
  }
  bool expired() const { return count_ >= limit_; }

 private:
  Checker& checker_;
  uint64_t limit_;
  uint64_t count_ = 0;
};

// Picosecond scheduler. Each clock toggles every half period, with an optional
// uniform jitter per half period; a gated clock can be stopped low and restarted.
class Scheduler {
 public:
  struct Edge {
    int clock;
    bool rising;
  };
  explicit Scheduler(Rng& rng) : rng_(rng) {}

  int add_clock(uint64_t period_ps, uint64_t phase_ps, uint64_t jitter_ps = 0, bool running = true) {
    clocks_.push_back({period_ps, jitter_ps, now_ + phase_ps, false, running});
    return static_cast<int>(clocks_.size()) - 1;
  }
  void set_period(int clock, uint64_t period_ps) { clocks_[clock].period = period_ps; }
  // Restarts a stopped clock: its first rising edge comes delay_ps from now.
  void start(int clock, uint64_t delay_ps) {
    Clock& c = clocks_[clock];
    if (c.running) return;
    c.running = true;
    c.level = false;
    c.next = now_ + delay_ps;
  }
  // Stops a clock after its next falling edge, so it rests low.
  void stop(int clock) { clocks_[clock].stop_when_low = true; }
  bool running(int clock) const { return clocks_[clock].running; }
  bool level(int clock) const { return clocks_[clock].level; }
  uint64_t now() const { return now_; }
  uint64_t period(int clock) const { return clocks_[clock].period; }

  // Advances to the earliest pending edge; returns false when no clock runs.
  bool next(Edge& edge) {
    int best = -1;
    for (size_t i = 0; i < clocks_.size(); ++i)
      if (clocks_[i].running && (best < 0 || clocks_[i].next < clocks_[best].next)) best = (int)i;
    if (best < 0) return false;
    Clock& c = clocks_[best];
    now_ = c.next;
    c.level = !c.level;
    edge = {best, c.level};
    uint64_t half = c.period / 2;
    if (c.jitter) half = half - c.jitter + rng_.range(0, 2 * c.jitter);
    c.next = now_ + half;
    if (!c.level && c.stop_when_low) {
      c.running = false;
      c.stop_when_low = false;
    }
    return true;
  }

 private:
  struct Clock {
    uint64_t period;
    uint64_t jitter;
    uint64_t next;
    bool level;
    bool running;
    bool stop_when_low = false;
  };
  Rng& rng_;
  std::vector<Clock> clocks_;
  uint64_t now_ = 0;
};

// One-shot timers built from stopped scheduler clocks: a timer is a 2 ps clock started
// with a delay and stopped at once, so it gives one rising edge (the event) and one
// falling edge 1 ps later (ignored). Free timers are reused.
class OneShotTimers {
 public:
  explicit OneShotTimers(Scheduler& sched) : sched_(sched) {}
  void after(uint64_t delay_ps, std::function<void()> action) {
    int id = -1;
    for (int candidate : ids_)
      if (!sched_.running(candidate) && !pending_.count(candidate)) {
        id = candidate;
        break;
      }
    if (id < 0) {
      id = sched_.add_clock(2, 0, 0, false);
      ids_.push_back(id);
    }
    sched_.start(id, delay_ps ? delay_ps : 1);
    sched_.stop(id);
    pending_[id] = std::move(action);
  }
  // True when the edge belongs to a timer; runs the action on its rising edge.
  bool handle(const Scheduler::Edge& edge) {
    auto it = pending_.find(edge.clock);
    if (it == pending_.end()) {
      for (int candidate : ids_)
        if (candidate == edge.clock) return true;
      return false;
    }
    if (!edge.rising) return true;
    std::function<void()> action = std::move(it->second);
    pending_.erase(it);
    action();
    return true;
  }

 private:
  Scheduler& sched_;
  std::vector<int> ids_;
  std::map<int, std::function<void()>> pending_;
};

}  // namespace iw
