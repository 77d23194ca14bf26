#include <zlib.h>

/* Some simulators build this file as C++, so keep C linkage for the import. */
#ifdef __cplusplus
extern "C" {
#endif

unsigned int vtr_crc32_update(unsigned int crc, unsigned char data)
{
    return (unsigned int)crc32((uLong)crc, &data, 1);
}

#ifdef __cplusplus
}
#endif
