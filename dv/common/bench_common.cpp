#include "bench_common.h"

#include <cstdio>
#include <cstring>
#include <exception>

namespace testbench {

void fail(const std::string& message) { throw TestFailure(message); }

uint64_t mask(int bits) { return bits >= 64 ? UINT64_MAX : (uint64_t{1} << bits) - 1; }

int64_t sign_extend(uint64_t value, int bits) {
  const uint64_t field = value & mask(bits);
  const uint64_t sign = uint64_t{1} << (bits - 1);
  return static_cast<int64_t>((field ^ sign) - sign);
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llX", static_cast<unsigned long long>(value));
  return text;
}

std::string Options::text(const std::string& key) const {
  const auto found = plusargs.find(key);
  return found == plusargs.end() ? std::string() : found->second;
}

uint64_t Options::number(const std::string& key, uint64_t fallback) const {
  const auto found = plusargs.find(key);
  if (found == plusargs.end()) return fallback;
  try {
    size_t used = 0;
    const uint64_t value = std::stoull(found->second, &used, 0);
    if (used != found->second.size()) throw std::invalid_argument(key);
    return value;
  } catch (const std::exception&) {
    fail("plusarg +" + key + " is not a number: " + found->second);
  }
}

Options parse_options(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    const char* arg = argv[i];
    if (arg[0] != '+' || std::strncmp(arg, "+verilator+", 11) == 0) continue;
    const std::string text(arg + 1);
    const size_t equals = text.find('=');
    if (equals == std::string::npos) {
      options.plusargs[text] = "";
    } else {
      options.plusargs[text.substr(0, equals)] = text.substr(equals + 1);
    }
  }
  options.test = options.text("test");
  options.argc = argc;
  options.argv = argv;
  return options;
}

int run_main(int argc, char** argv, const std::function<void(const Options&)>& run,
             const std::function<void()>& failure_report) {
  std::string name = "unknown";
  std::string seed = "?";
  Options options;
  try {
    options = parse_options(argc, argv);
    name = options.test.empty() ? name : options.test;
    options.seed = options.number("seed", 1);
    seed = std::to_string(options.seed);
    if (options.test.empty()) fail("plusarg +test=<name> is required");
    run(options);
    std::printf("PASS %s seed=%s\n", name.c_str(), seed.c_str());
    std::fflush(stdout);
    return 0;
  } catch (const std::exception& error) {
    std::string headline = error.what();
    if (failure_report) {
      const size_t end = headline.find('\n');
      if (end != std::string::npos) {
        std::printf("%s\n", headline.substr(end + 1).c_str());
        headline.resize(end);
      }
      failure_report();
    }
    std::printf("FAIL %s seed=%s: %s\n", name.c_str(), seed.c_str(), headline.c_str());
    std::fflush(stdout);
    return 1;
  }
}

}  // namespace testbench
