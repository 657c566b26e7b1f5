#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "edg_regs.h"

/* some simulators build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

int edg_log_reserve_reset(int trackers) { return (int)EDG_LOG_RESERVE_RESET(trackers); }

int edg_trace_urgent_reset(int records) { return (int)EDG_TRACE_URGENT_RESET(records); }

int edg_trace_ring_lines(int records) { return (int)EDG_TRACE_RING_LINES(records); }

#ifdef __cplusplus
}
#endif
