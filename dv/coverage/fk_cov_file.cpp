#include <unistd.h>

#include <string>

#include "verilated.h"

// Tests of one binary run in parallel, each with its output sent to its own log, so
// the coverage data of a run is written beside that log (test.log gives test.dat).
// Output that is not a .log file keeps the simulator's default name.
extern "C" void fk_cov_file_name() {
  char path[4096];
  ssize_t length = readlink("/proc/self/fd/1", path, sizeof path - 1);
  if (length <= 0) {
    return;
  }
  std::string log(path, static_cast<size_t>(length));
  const std::string suffix = ".log";
  if (log.size() <= suffix.size() ||
      log.compare(log.size() - suffix.size(), suffix.size(), suffix) != 0) {
    return;
  }
  Verilated::threadContextp()->coverageFilename(log.substr(0, log.size() - suffix.size()) +
                                                ".dat");
}
