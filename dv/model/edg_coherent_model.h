#ifndef EDG_COHERENT_MODEL_H
#define EDG_COHERENT_MODEL_H

#include <stdint.h>

#include "edg_regs.h"

/* values of the specification, for a register header that predates coherent sharing */
#ifndef EDG_OP_RDS
#define EDG_OP_RDS           3u
#define EDG_OP_RDO           4u
#define EDG_OP_WB            5u
#define EDG_OP_EVC           6u
#define EDG_OP_SNP_ACK       8u
#define EDG_OP_SNP_DATA_ACK  9u
#define EDG_RSP_SNP_INV      4u
#define EDG_RSP_SNP_DATA     5u
#define EDG_ERR_NOT_COHERENT 6u
#define EDG_SNOOP_ID_BITS    10u
#endif
#ifndef EDG_FILTER_REG
#define EDG_LARGE_FILTER_SETS   1024u
#define EDG_LARGE_FILTER_WAYS   8u
#define EDG_SMALL_FILTER_SETS   256u
#define EDG_SMALL_FILTER_WAYS   4u
#define EDG_FILTER_REG(c, off)  (0x600u + 0x040u * (unsigned)(c) + (unsigned)(off))
#define EDG_FREG_LOOKUPS          0x00u
#define EDG_FREG_HITS             0x04u
#define EDG_FREG_VICTIMS          0x08u
#define EDG_FREG_EVICTIONS        0x0Cu
#define EDG_FREG_SNOOPS           0x10u
#define EDG_FREG_OWNER_TRANSFERS  0x14u
#define EDG_FREG_POISONED_LINES   0x18u
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* opcode kinds, from the request table */
int op_reads(int op);
int op_writes(int op);

/* requests, responses and memory commands, as the memory model sees them */
int coherent_request(int host, int tag, int op, uint64_t pool, int channel, int passes, int coherent, int64_t cycle);
void coherent_response(int host, int tag, int channel, int coherent, int passed, int64_t cycle);
int coherent_expects_write(int channel, int id, uint64_t pool);
int coherent_take_write(int channel, int id, uint64_t pool, const uint32_t *data, uint64_t strobe, int user,
                        int64_t cycle);
int coherent_own_access(int channel, int id, uint64_t pool, int op, int64_t cycle);
void coherent_note_b(int channel, int id, int resp, int64_t cycle);
void coherent_reset(void);
void coherent_host_down(int host);
void coherent_final(int64_t cycle);
int coherent_pool_is_coherent(uint64_t pool);
void coherent_log_commands(int *holders, int *owner, int host, int op, int *write_back, int *own_access);
void edg_model_coherent_build(int sets, int ways);

/* from the memory model */
int64_t edg_model_pool_line(int host, int64_t host_line);
int edg_channel_of(int64_t pool);

#ifdef __cplusplus
}
#endif

#endif
