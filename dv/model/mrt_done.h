// CAL_STATUS.DONE watch
#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace mrt {

// A BUSY 0 read of CAL_STATUS is judged once the ports have shown the
// following retry window. DONE 0 needs a line that failed just before the
// read, a retry that starts afterwards or a drop by the rail, and DONE 1
// needs the next ring start to have a start of another kind ahead of it.
class DoneWatch {
 public:
  static constexpr uint64_t kRetryReach = 8400;
  static constexpr uint64_t kAnswerReach = 16;
  static constexpr int kPhaseLines = 8;
  static constexpr uint64_t kKeptBack = 64;
  static constexpr uint64_t kHaltReach = 4;

  struct Verdict {
    bool good = true;
    std::string detail;
  };

  void reset();
  void ring_on(int line, uint64_t cycle);
  void ring_off(int line, uint64_t cycle);
  void start_cause(uint64_t cycle, const char* what);
  void drop(uint64_t cycle);
  void halt(uint64_t cycle);
  void read(uint64_t edge, uint64_t from, bool done);
  std::vector<Verdict> resolve(uint64_t seen_until, uint64_t stepped, bool final);

 private:
  struct Event {
    uint64_t cycle = 0;
    int line = -1;
    std::string what;
  };
  struct Read {
    uint64_t edge = 0;
    uint64_t from = 0;
    bool done = false;
  };
  std::deque<Event> rises_;
  std::deque<Event> falls_;
  std::deque<Event> causes_;
  std::deque<uint64_t> drops_;
  std::deque<uint64_t> halts_;
  std::deque<Read> reads_;
  Verdict judge(const Read& read) const;
  void trim(uint64_t oldest);
};

}  // namespace mrt
