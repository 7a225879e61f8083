// Check results and the closing verdict

#include "report.h"

#include <ostream>

namespace mrt::bench {

void Report::check(const std::string& name, bool passed, const std::string& figures,
                   const std::vector<std::string>& misses) {
  CheckResult result;
  result.name = name;
  result.passed = passed;
  result.figures = figures;
  result.misses = misses;
  if (!passed && result.misses.empty()) result.misses.push_back(figures);
  results_.push_back(result);

  out_ << (passed ? "PASS " : "FAIL ") << name;
  if (!figures.empty()) out_ << ": " << figures;
  out_ << '\n';
  if (!passed) {
    for (size_t index = 0; index < result.misses.size() && index < kMissesShown; ++index) {
      out_ << "    miss: " << result.misses[index] << '\n';
    }
    if (result.misses.size() > kMissesShown) {
      out_ << "    ... " << result.misses.size() - kMissesShown << " more\n";
    }
  }
  out_.flush();
}

void Report::note(const std::string& text) {
  out_ << "  " << text << '\n';
  out_.flush();
}

bool Report::all_passed() const {
  if (results_.empty()) return false;
  for (const auto& result : results_) {
    if (!result.passed) return false;
  }
  return true;
}

int Report::finish() {
  int failed = 0;
  for (const auto& result : results_) failed += result.passed ? 0 : 1;
  const int passed = static_cast<int>(results_.size()) - failed;
  out_ << '\n' << "Summary: " << passed << " passed, " << failed << " failed\n";
  if (failed > 0) {
    out_ << "Misses:\n";
    for (const auto& result : results_) {
      if (!result.passed) out_ << "  " << result.name << ": " << result.misses.front() << '\n';
    }
  }
  const bool ok = all_passed();
  out_ << (ok ? "TEST PASSED" : "TEST FAILED") << std::endl;
  return ok ? 0 : 1;
}

}  // namespace mrt::bench
