// CAL_STATUS.DONE watch

#include "mrt_done.h"

#include <cstdio>

namespace mrt {

void DoneWatch::reset() {
  rises_.clear();
  falls_.clear();
  causes_.clear();
  drops_.clear();
  halts_.clear();
  reads_.clear();
}

void DoneWatch::ring_on(int line, uint64_t cycle) { rises_.push_back({cycle, line, ""}); }

void DoneWatch::ring_off(int line, uint64_t cycle) { falls_.push_back({cycle, line, ""}); }

void DoneWatch::start_cause(uint64_t cycle, const char* what) { causes_.push_back({cycle, -1, what}); }

void DoneWatch::drop(uint64_t cycle) { drops_.push_back(cycle); }

void DoneWatch::halt(uint64_t cycle) { halts_.push_back(cycle); }

void DoneWatch::read(uint64_t edge, uint64_t from, bool done) { reads_.push_back({edge, from, done}); }

DoneWatch::Verdict DoneWatch::judge(const Read& read) const {
  const uint64_t last = read.edge + kRetryReach;

  // Find the first ring start after the read and whether another start led it
  auto first_rise = [&](int lines) -> const Event* {
    for (const Event& event : rises_) {
      if (event.cycle >= read.from && event.cycle <= last && event.line < lines) return &event;
    }
    return nullptr;
  };
  // A rail that stops drops every stage enable, which is no take-out
  auto halted = [&](const Event& event) {
    if (event.what != "take-out") return false;
    for (uint64_t cycle : halts_) {
      if (cycle <= event.cycle && event.cycle <= cycle + kHaltReach) return true;
    }
    return false;
  };
  auto led = [&](const Event* rise) {
    for (const Event& event : causes_) {
      if (event.cycle >= read.from && event.cycle <= rise->cycle && !halted(event)) return true;
    }
    return false;
  };
  char buffer[200];

  // The replica's ring also runs while it tracks, so only a phase ring counts
  if (read.done) {
    const Event* rise = first_rise(kPhaseLines);
    const bool bad = rise != nullptr && !led(rise);
    std::snprintf(buffer, sizeof buffer, "CAL_STATUS.DONE 1 at edge %llu, but line %d's ring started at %llu with no "
                  "new start", static_cast<unsigned long long>(read.edge), bad ? rise->line : -1,
                  static_cast<unsigned long long>(bad ? rise->cycle : 0));
    return {!bad, buffer};
  }

  // Accept a failure waiting for its answer, a retry or a drop by the rail
  const Event* rise = first_rise(kPhaseLines + 1);
  const bool retry = rise != nullptr && !led(rise);
  bool dropped = false;
  for (uint64_t cycle : drops_) dropped = dropped || (cycle >= read.from && cycle <= last);
  bool answering = false;
  for (const Event& event : falls_) {
    answering = answering || (event.cycle + kAnswerReach >= read.edge && event.cycle <= read.edge);
  }
  std::snprintf(buffer, sizeof buffer, "CAL_STATUS.DONE 0 with BUSY 0 at edge %llu, but no attempt ended just before, "
                "and no retry started nor did the rail drop one up to %llu",
                static_cast<unsigned long long>(read.edge), static_cast<unsigned long long>(last));
  return {retry || dropped || answering, buffer};
}

void DoneWatch::trim(uint64_t oldest) {
  auto old = [&](std::deque<Event>& events) {
    while (!events.empty() && events.front().cycle < oldest) events.pop_front();
  };
  old(rises_);
  old(falls_);
  old(causes_);
  while (!drops_.empty() && drops_.front() < oldest) drops_.pop_front();
  while (!halts_.empty() && halts_.front() < oldest) halts_.pop_front();
}

std::vector<DoneWatch::Verdict> DoneWatch::resolve(uint64_t seen_until, uint64_t stepped, bool final) {
  std::vector<Verdict> verdicts;
  while (!reads_.empty() && (final || reads_.front().edge + kRetryReach < seen_until)) {
    verdicts.push_back(judge(reads_.front()));
    reads_.pop_front();
  }
  const uint64_t oldest = reads_.empty() ? stepped : reads_.front().from;
  trim(oldest > kKeptBack ? oldest - kKeptBack : 0);
  return verdicts;
}

}  // namespace mrt
