#ifndef EDG_TRACE_MODEL_H
#define EDG_TRACE_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* memory and request model, for the capture model */
#if defined(__GNUC__)
void model_fail(int64_t cycle, const char *format, ...) __attribute__((format(printf, 2, 3)));
#else
void model_fail(int64_t cycle, const char *format, ...);
#endif
int model_hosts(void);
int model_channels(void);
int model_channel_bits(void);
uint64_t model_pool_of(int channel, uint64_t channel_line);
uint64_t model_log_first_line(void);
void model_line_read(uint64_t pool, uint32_t *data, int *poison);
int model_fault_fails_read(int channel, uint64_t channel_line);

/* capture model, told of every request and memory command */
void trace_note_request(int host, int tag, int op, uint64_t pool, int channel, int status, int ambiguous,
                        int coherent, uint64_t uid, int64_t cycle);
void trace_note_host_down(int host, int64_t cycle);
long trace_note_host_command(int channel, uint64_t pool, int write, int64_t cycle);
void trace_note_host_data(int channel, long index, uint64_t uid);
void trace_note_log_write(int channel, uint64_t channel_line, int64_t cycle);
void trace_note_log_data(int channel, uint64_t channel_line, const uint32_t *data, uint64_t strobe, int user,
                         int64_t cycle);
void trace_note_log_done(int channel, uint64_t channel_line, int resp, int64_t cycle);
void trace_note_log_read(int channel, uint64_t channel_line, int64_t cycle);
void trace_note_reset(int64_t cycle);

/* the damaged region line of a channel as TRACE_DAMAGED holds it in a cycle, for the replay model */
int trace_damage_at(int channel, int64_t cycle, uint64_t *line);

/* replay model, told of every log read answer */
void trace_note_log_answer(int channel, uint64_t channel_line, int resp, int user, int64_t cycle);
void replay_note_reset(int64_t cycle);

#ifdef __cplusplus
}
#endif

#endif
