// Environment lookup for the transparent-clock testbench

#include <cstdlib>

extern "C" const char* dmp_tc_getenv(const char* name) {
  const char* value = std::getenv(name);
  return value ? value : "";
}
