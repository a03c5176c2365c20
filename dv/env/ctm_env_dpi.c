// Testbench environment lookups for DPI-C

#include <stdlib.h>

#ifdef __cplusplus
#include "verilated.h"
extern "C" {
#endif

// Read an environment variable, empty when unset
const char *ctm_env_getenv(const char *name) {
  const char *value = getenv(name);
  return value ? value : "";
}

// Number of assertion and $error messages so far, or -1 when it cannot be read
int ctm_env_error_count(void) {
#ifdef __cplusplus
  return (int)Verilated::threadContextp()->errorCount();
#else
  return -1;
#endif
}

#ifdef __cplusplus
}
#endif
