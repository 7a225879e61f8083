// Shared steps of the scenario commands
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "session.h"

namespace mrt::sim {

// Cause-log entries of one line, read at or after a time
std::vector<LogEntry> line_log_entries(Session& session, int line, uint64_t after_ps = 0);

// Name of a delay line for reports
std::string line_name(int line);

// One cause-log entry as text
std::string describe_log_entry(const LogEntry& entry);

// Print the run's operating point, delay lines and faults
void print_scenario_header(Session& session, const std::string& command, const std::string& scenario);

// Reset, configure and enable the rail; false if the configuration failed
bool begin_scenario(Session& session, const std::string& command, const std::string& scenario, bool sharing_off);

// Power good risen, within the budget after rail enable unless it is 0
void check_power_good(Session& session, uint64_t budget_ps);

// On-time of every phase not in the skip mask, within the limit
void check_all_on_time(Session& session, const std::string& name, uint64_t from_ps, uint64_t to_ps, uint32_t skip = 0);

}  // namespace mrt::sim
