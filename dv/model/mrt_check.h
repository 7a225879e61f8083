// Scored check with counts and first misses
#pragma once

#include <cstdint>
#include <ostream>
#include <string>
#include <vector>

namespace mrt {

class Check {
 public:
  static constexpr size_t kMissesKept = 10;

  Check() = default;
  explicit Check(std::string name) : name_(std::move(name)) {}

  const std::string& name() const { return name_; }
  uint64_t scored() const { return scored_; }
  uint64_t misses() const { return misses_; }
  bool passed() const { return scored_ > 0 && misses_ == 0; }

  // Scores one event; returns the verdict so callers can resynchronize
  bool score(bool good, const std::string& detail = std::string()) {
    ++scored_;
    if (!good) miss(detail);
    return good;
  }

  // A miss that is not tied to one scored event
  void miss(const std::string& detail) {
    ++misses_;
    if (first_misses_.size() < kMissesKept) first_misses_.push_back(detail);
  }

  void note(const std::string& text) { notes_.push_back(text); }

  void print(std::ostream& out) const {
    const char* verdict = passed() ? "PASS" : "FAIL";
    out << verdict << " " << name_ << ": " << scored_ << " scored, " << misses_ << " missed";
    if (scored_ == 0) out << " (nothing scored)";
    out << "\n";
    for (const auto& text : notes_) out << "    note: " << text << "\n";
    for (const auto& text : first_misses_) out << "    miss: " << text << "\n";
  }

 private:
  std::string name_;
  uint64_t scored_ = 0;
  uint64_t misses_ = 0;
  std::vector<std::string> first_misses_;
  std::vector<std::string> notes_;
};

}  // namespace mrt
