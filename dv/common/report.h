// Check results and the closing verdict
#pragma once

#include <iosfwd>
#include <string>
#include <vector>

namespace mrt::bench {

struct CheckResult {
  std::string name;
  bool passed = false;
  std::string figures;
  std::vector<std::string> misses;
};

class Report {
 public:
  explicit Report(std::ostream& out) : out_(out) {}

  // Record and print one check at once, so progress shows as the run goes
  void check(const std::string& name, bool passed, const std::string& figures,
             const std::vector<std::string>& misses = {});
  void fail(const std::string& name, const std::string& reason) { check(name, false, reason, {reason}); }
  void note(const std::string& text);

  bool all_passed() const;
  int finish();

  std::ostream& out() { return out_; }

 private:
  static constexpr size_t kMissesShown = 12;

  std::ostream& out_;
  std::vector<CheckResult> results_;
};

}  // namespace mrt::bench
