#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <zlib.h>

/* verilator builds this file as c++ */
#ifdef __cplusplus
extern "C" {
#endif

#define NI_MAX_BYTES 256

static unsigned char ni_message[NI_MAX_BYTES];
static unsigned ni_message_len;

void ni_crc_clear(void) { ni_message_len = 0; }

/* bytes of a word in little-endian order */
void ni_crc_push(uint64_t word) {
  if (ni_message_len + 8 > NI_MAX_BYTES) {
    fprintf(stderr, "FAIL tb_ni: message longer than %d bytes\n", NI_MAX_BYTES);
    exit(1);
  }
  for (int i = 0; i < 8; i++) {
    ni_message[ni_message_len++] = (unsigned char)(word >> (8 * i));
  }
}

uint32_t ni_crc_value(void) { return (uint32_t)crc32(0L, ni_message, ni_message_len); }

#ifdef __cplusplus
}
#endif
