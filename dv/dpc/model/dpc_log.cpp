// Droop and power controller event log

#include <algorithm>

#include "dpc_state.h"

namespace dpc {

namespace {

LogEntry stamped(uint8_t cause, int domain, uint32_t now) {
  LogEntry entry;
  entry.time_stamp = now;
  entry.cause = cause;
  entry.domain = static_cast<uint8_t>(domain);
  return entry;
}

}  // namespace

void log_edge(const ModelState& current, const CycleView& view, ModelState& next, std::vector<LogRecord>& written) {
  const LogState& now = current.log;
  LogState& after = next.log;

  // Gather the requests in source order
  std::vector<LogEntry> requests;
  for (int domain = 0; domain < view.num_domains; ++domain) {
    const bool active = view.active[domain];
    const PowerDomain& meter = current.power.domain[domain];
    if (active && current.droop[domain].request.valid) requests.push_back(current.droop[domain].request.entry);
    if (active && current.sense[domain].lost_rose) requests.push_back(stamped(kCauseSenseLost, domain, view.now));
    if (active && current.sense[domain].stuck_rose) requests.push_back(stamped(kCauseSenseStuck, domain, view.now));
    if (meter.request_lost) requests.push_back(stamped(kCauseTelemLost, domain, view.now));
    if (meter.request_returned) requests.push_back(stamped(kCauseTelemReturned, domain, view.now));
    if (meter.request_cur_trip) requests.push_back(stamped(kCauseDomCurrent, domain, view.now));
    if (current.limiter.floor_rose[domain]) requests.push_back(stamped(kCauseCapFloor, domain, view.now));
  }
  if (current.power.request_package_trip) requests.push_back(stamped(kCausePkgPower, 0, view.now));

  // Pop first, then write behind the held entries
  int count = now.count;
  if (current.registers.pop && count > 0) {
    for (int index = 0; index + 1 < kLogDepth; ++index) after.entry[index] = now.entry[index + 1];
    after.entry[kLogDepth - 1] = LogEntry();
    --count;
  }
  const int room = kLogDepth - count;
  const int accepted = std::min<int>(room, static_cast<int>(requests.size()));
  for (int index = 0; index < accepted; ++index) {
    after.entry[count + index] = requests[index];
    LogRecord record;
    record.cycle = view.cycle + 1;
    record.time_stamp = requests[index].time_stamp;
    record.duration = requests[index].duration;
    record.cause = requests[index].cause;
    record.domain = requests[index].domain;
    record.level = requests[index].level;
    record.deficit = requests[index].deficit;
    written.push_back(record);
  }
  const int dropped = static_cast<int>(requests.size()) - accepted;
  after.count = count + accepted;
  after.drops = std::min<uint32_t>(now.drops + static_cast<uint32_t>(dropped), 0xFFFF);
  after.pushed = accepted > 0;
  after.dropped = dropped > 0;
}

}  // namespace dpc
