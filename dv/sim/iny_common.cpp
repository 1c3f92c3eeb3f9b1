#include "iny_common.h"

#include <cstdarg>

int g_trace = 0;

ErrorLog &errors() {
  static ErrorLog log;
  return log;
}

void ErrorLog::fail(uint64_t cycle, const char *who, const char *fmt, ...) {
  char text[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof(text), fmt, args);
  va_end(args);
  if (count_ == 0) first_ = std::string(who) + ": " + text;
  if (count_ < limit_) printf("ERROR cycle %llu %s: %s\n", static_cast<unsigned long long>(cycle), who, text);
  ++count_;
}

void StableCheck::sample(uint64_t cycle, const char *what, bool valid, bool ready,
                         const std::vector<uint64_t> &payload) {
  if (held_) {
    if (!valid)
      errors().fail(cycle, "link", "%s valid dropped before ready", what);
    else if (payload != last_)
      errors().fail(cycle, "link", "%s payload changed while stalled", what);
  }
  held_ = valid && !ready;
  last_ = payload;
}

void copy_wide(const uint32_t *words, uint8_t *bytes) { memcpy(bytes, words, kLineBytes); }

void copy_to_wide(const uint8_t *bytes, uint32_t *words) { memcpy(words, bytes, kLineBytes); }
