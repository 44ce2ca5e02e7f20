// OpenOCD as the probe of a bench: the request letters of its remote_bitbang protocol,
// the OpenOCD process with its output collected, the loopback server loop, and the
// checks of the session and of OpenOCD's output that every such bench makes.
#pragma once

#include <arpa/inet.h>
#include <fcntl.h>
#include <netinet/in.h>
#include <poll.h>
#include <signal.h>
#include <sys/socket.h>
#include <sys/wait.h>
#include <unistd.h>

#include <cerrno>
#include <chrono>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <sstream>
#include <string>

#include "iw_sim.h"

namespace iw {
namespace bitbang {

// What the protocol carried; trst_asserts is counted by the bench (it knows the pin).
struct Counts {
  uint64_t letters = 0, writes = 0, reads = 0, resets = 0, trst_asserts = 0, blinks = 0,
           bad_letters = 0;
  bool quit_seen = false;
};

// One request letter to the target's jtag_write(tck, tms, tdi), read_tdo() and
// jtag_reset(trst, srst); appends any reply to `reply`. Returns false on Quit.
template <class Target>
bool serve(Target& target, Counts& counts, Checker& chk, char letter, std::string& reply) {
  ++counts.letters;
  if (letter >= '0' && letter <= '7') {
    int v = letter - '0';
    ++counts.writes;
    target.jtag_write(v & 4, v & 2, v & 1);
    return true;
  }
  switch (letter) {
    case 'R': {
      ++counts.reads;
      reply.push_back(target.read_tdo() ? '1' : '0');
      return true;
    }
    case 'r': ++counts.resets; target.jtag_reset(false, false); return true;
    case 's': ++counts.resets; target.jtag_reset(false, true); return true;
    case 't': ++counts.resets; target.jtag_reset(true, false); return true;
    case 'u': ++counts.resets; target.jtag_reset(true, true); return true;
    case 'B':
    case 'b': ++counts.blinks; return true;
    case 'Q': counts.quit_seen = true; return false;
    default:
      if (++counts.bad_letters <= 5)
        chk.fail("unexpected remote_bitbang letter 0x%02X", letter & 0xFF);
      return true;
  }
}

// How OpenOCD is run: the executable, the target configuration, the script run after
// the port command, and the tag the child prints when the executable cannot be run.
struct Launch {
  std::string exe, cfg_target, cfg_script, exec_failed_tag;
};

// The outcome of one OpenOCD session.
struct Session {
  bool started = false, connected = false, timed_out = false;
  int exit_status = -1;
  double wall_s = 0;
  std::string output;
};

class OpenOcd {
 public:
  OpenOcd(Checker& chk, const Launch& launch) : chk_(chk), launch_(launch) {}

  // Forks OpenOCD with its standard output and error on a pipe read by read_output().
  bool start(int port) {
    for (const std::string& f : {launch_.cfg_target, launch_.cfg_script})
      if (access(f.c_str(), R_OK) != 0) {
        chk_.fail("OpenOCD configuration %s is missing", f.c_str());
        return false;
      }
    const std::string& exe = launch_.exe;
    std::string port_cmd = "remote_bitbang port " + std::to_string(port);
    int fds[2];
    if (pipe(fds) != 0) {
      chk_.fail("pipe: %s", std::strerror(errno));
      return false;
    }
    std::fflush(stdout);
    child_ = fork();
    if (child_ < 0) {
      chk_.fail("fork: %s", std::strerror(errno));
      return false;
    }
    if (child_ == 0) {
      dup2(fds[1], 1);
      dup2(fds[1], 2);
      close(fds[0]);
      close(fds[1]);
      execlp(exe.c_str(), exe.c_str(), "-f", launch_.cfg_target.c_str(), "-c", port_cmd.c_str(),
             "-f", launch_.cfg_script.c_str(), (char*)nullptr);
      std::fprintf(stderr, "%s %s: %s\n", launch_.exec_failed_tag.c_str(), exe.c_str(),
                   std::strerror(errno));
      _exit(127);
    }
    close(fds[1]);
    out_fd_ = fds[0];
    fcntl(out_fd_, F_SETFL, O_NONBLOCK);
    std::printf("openocd started: %s -f %s -c \"%s\" -f %s\n", exe.c_str(),
                launch_.cfg_target.c_str(), port_cmd.c_str(), launch_.cfg_script.c_str());
    return true;
  }

  void read_output() {
    char buf[4096];
    for (;;) {
      ssize_t n = read(out_fd_, buf, sizeof buf);
      if (n > 0) {
        output_.append(buf, size_t(n));
        continue;
      }
      if (n == 0) {
        close(out_fd_);
        out_fd_ = -1;
      }
      return;
    }
  }

  // Serves the letters of OpenOCD's connection on the listening socket `lsock` until
  // OpenOCD has exited, its output is drained and its connection closed, or until the
  // time-out or the watchdog; OpenOCD still running then is asked to stop, then forced.
  template <class ServeLetter>
  void serve_session(int lsock, double timeout_s, const Watchdog& wd, Session& s,
                     ServeLetter serve_letter) {
    auto t0 = std::chrono::steady_clock::now();
    int conn = -1;
    bool child_done = !s.started;
    std::string reply;
    while (s.started) {
      double elapsed =
          std::chrono::duration<double>(std::chrono::steady_clock::now() - t0).count();
      if (elapsed > timeout_s) {
        s.timed_out = true;
        break;
      }
      if (wd.expired()) break;
      if (!child_done) {
        int status;
        if (waitpid(child_, &status, WNOHANG) == child_) {
          s.exit_status = WIFEXITED(status) ? WEXITSTATUS(status) : 128 + WTERMSIG(status);
          child_done = true;
        }
      }
      if (child_done && out_fd_ < 0 && conn < 0) break;
      pollfd pfd[2];
      int n = 0;
      int sock_fd = conn >= 0 ? conn : (s.connected ? -1 : lsock);
      if (sock_fd >= 0) pfd[n++] = {sock_fd, POLLIN, 0};
      int out_index = -1;
      if (out_fd_ >= 0) {
        out_index = n;
        pfd[n++] = {out_fd_, POLLIN, 0};
      }
      if (n == 0) {
        usleep(2000);
        continue;
      }
      poll(pfd, nfds_t(n), 50);
      if (out_index >= 0 && (pfd[out_index].revents & (POLLIN | POLLHUP))) read_output();
      if (sock_fd >= 0 && (pfd[0].revents & (POLLIN | POLLHUP | POLLERR))) {
        if (sock_fd == lsock) {
          conn = accept(lsock, nullptr, nullptr);
          if (conn >= 0) {
            s.connected = true;
            close(lsock);
            lsock = -1;
          }
          continue;
        }
        char buf[8192];
        ssize_t got = recv(conn, buf, sizeof buf, 0);
        if (got <= 0) {
          close(conn);
          conn = -1;
          continue;
        }
        reply.clear();
        bool open = true;
        for (ssize_t i = 0; i < got && open && !wd.expired(); ++i)
          open = serve_letter(buf[i], reply);
        size_t sent = 0;
        while (sent < reply.size()) {
          ssize_t w = send(conn, reply.data() + sent, reply.size() - sent, MSG_NOSIGNAL);
          if (w <= 0) break;
          sent += size_t(w);
        }
        if (!open) {
          close(conn);
          conn = -1;
        }
      }
    }
    if (lsock >= 0) close(lsock);
    if (conn >= 0) close(conn);
    if (!child_done && child_ > 0) {
      kill(child_, SIGTERM);
      int status = 0;
      pid_t r = 0;
      for (int i = 0; i < 100 && r == 0; ++i) {
        usleep(10000);
        r = waitpid(child_, &status, WNOHANG);
      }
      if (r == 0) {
        kill(child_, SIGKILL);
        waitpid(child_, &status, 0);
        std::printf("openocd did not stop on SIGTERM; killed\n");
      }
    }
    if (out_fd_ >= 0) {
      read_output();
      if (out_fd_ >= 0) close(out_fd_);
    }
    s.wall_s = std::chrono::duration<double>(std::chrono::steady_clock::now() - t0).count();
    s.output = output_;
  }

 private:
  Checker& chk_;
  Launch launch_;
  pid_t child_ = -1;
  int out_fd_ = -1;
  std::string output_;
};

// A loopback listening socket on a free port; false, after a failure, when none.
inline bool listen_loopback(Checker& chk, int& lsock, int& port) {
  lsock = socket(AF_INET, SOCK_STREAM, 0);
  sockaddr_in addr{};
  addr.sin_family = AF_INET;
  addr.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  addr.sin_port = 0;
  socklen_t alen = sizeof addr;
  if (lsock < 0 || bind(lsock, (sockaddr*)&addr, sizeof addr) != 0 || listen(lsock, 1) != 0 ||
      getsockname(lsock, (sockaddr*)&addr, &alen) != 0) {
    chk.fail("loopback socket: %s", std::strerror(errno));
    return false;
  }
  port = ntohs(addr.sin_port);
  std::printf("remote_bitbang on 127.0.0.1:%d\n", port);
  return true;
}

// Starts OpenOCD on the port of `lsock` and serves its session (OpenOcd::serve_session).
template <class ServeLetter>
Session run_session(Checker& chk, const Launch& launch, int lsock, int port, double timeout_s,
                    const Watchdog& wd, ServeLetter serve_letter) {
  Session s;
  OpenOcd openocd(chk, launch);
  s.started = openocd.start(port);
  IW_CHECK(chk, s.started, "OpenOCD did not start");
  openocd.serve_session(lsock, timeout_s, wd, s, serve_letter);
  return s;
}

inline void print_output(const Session& s) {
  std::printf("---- OpenOCD output ----\n%s", s.output.c_str());
  if (!s.output.empty() && s.output.back() != '\n') std::printf("\n");
  std::printf("---- end of OpenOCD output ----\n");
}

// The session ran to its end: in time, within the watchdog, connected, quit, with TDO
// read, the script's TRST_n pulse at the pins and no unexpected letter.
inline void check_session(Checker& chk, const Session& s, const Counts& counts, double timeout_s,
                          bool watchdog_expired, const char* watchdog_what) {
  IW_CHECK(chk, !s.timed_out, "time-out: OpenOCD not done after %g s", timeout_s);
  IW_CHECK(chk, !watchdog_expired, "%s watchdog expired", watchdog_what);
  IW_CHECK(chk, s.connected, "OpenOCD never connected");
  IW_CHECK(chk, counts.quit_seen, "OpenOCD never sent Quit");
  IW_CHECK(chk, counts.reads > 0, "OpenOCD read no TDO bit");
  IW_CHECK(chk, counts.trst_asserts >= 1, "the script's TRST_n pulse never reached the pins");
  IW_CHECK(chk, counts.bad_letters == 0, "%llu unexpected letters",
           (unsigned long long)counts.bad_letters);
}

// OpenOCD's own account: no error line, no failed exec, a clean exit.
inline void check_exit(Checker& chk, const Session& s, const Launch& launch) {
  std::istringstream lines(s.output);
  std::string line;
  int errors = 0;
  while (std::getline(lines, line))
    if (line.rfind("Error", 0) == 0 || line.find(launch.exec_failed_tag) != std::string::npos) {
      if (++errors <= 5) chk.fail("OpenOCD: %s", line.c_str());
    }
  chk.count_check();
  IW_CHECK(chk, s.exit_status == 0, "OpenOCD exit status %d, expected 0", s.exit_status);
}

inline void print_counts(const Counts& counts) {
  std::printf("MEASURE bitbang_writes=%llu reads=%llu resets=%llu trst=%llu blinks=%llu\n",
              (unsigned long long)counts.writes, (unsigned long long)counts.reads,
              (unsigned long long)counts.resets, (unsigned long long)counts.trst_asserts,
              (unsigned long long)counts.blinks);
}

// The one line of the output that holds `tag` followed by a space (or, where
// `at_line_end`, that ends with `tag`): what follows the tag, in `rest`. False, with
// the reason, when it is missing or printed more than once.
inline bool find_tagged_line(const std::string& output, const std::string& tag, bool at_line_end,
                             std::string& rest, std::string& why) {
  std::istringstream lines(output);
  std::string line;
  int hits = 0;
  while (std::getline(lines, line)) {
    size_t at = line.find(tag + " ");
    if (at_line_end && at == std::string::npos && line.size() >= tag.size() &&
        line.compare(line.size() - tag.size(), tag.size(), tag) == 0)
      at = line.size() - tag.size();
    if (at == std::string::npos) continue;
    ++hits;
    rest = line.substr(at + tag.size());
  }
  if (hits != 1) {
    why = hits == 0 ? "missing" : "printed " + std::to_string(hits) + " times";
    return false;
  }
  return true;
}

// A hexadecimal field as OpenOCD prints drscan values, with or without 0x.
inline bool parse_hex(const std::string& word, uint64_t& value, std::string& why) {
  std::string digits = word;
  if (digits.size() > 2 && digits[0] == '0' && (digits[1] == 'x' || digits[1] == 'X'))
    digits = digits.substr(2);
  if (digits.empty() || digits.size() > 16 ||
      digits.find_first_not_of("0123456789abcdefABCDEF") != std::string::npos) {
    why = "field '" + word + "' is not hexadecimal";
    return false;
  }
  value = std::strtoull(digits.c_str(), nullptr, 16);
  return true;
}

}  // namespace bitbang
}  // namespace iw
