/* Header reference for the sequencer testbench */
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

static uint16_t crc_table[256];
static int crc_table_ready;

/* Build the byte table of CRC-16/CCITT, polynomial 0x1021 */
static void build_table(void)
{
    for (int byte = 0; byte < 256; byte++) {
        uint16_t crc = (uint16_t)(byte << 8);
        for (int bit = 0; bit < 8; bit++)
            crc = (crc & 0x8000) ? (uint16_t)((crc << 1) ^ 0x1021) : (uint16_t)(crc << 1);
        crc_table[byte] = crc;
    }
    crc_table_ready = 1;
}

/* CRC over header bits 63:16, six bytes, most significant first */
int model_seq_crc(uint64_t header)
{
    uint16_t crc = 0xFFFF;
    if (!crc_table_ready)
        build_table();
    for (int byte = 0; byte < 6; byte++) {
        uint8_t data = (uint8_t)(header >> (56 - 8 * byte));
        crc = (uint16_t)((crc << 8) ^ crc_table[((crc >> 8) ^ data) & 0xFF]);
    }
    return crc;
}

/* Status bits: 1 HDR_OK, 2 CRC_ERR, 4 FIELD_ERR */
int model_seq_status(uint64_t header)
{
    unsigned version = (unsigned)(header >> 60) & 0xF;
    unsigned modulation = (unsigned)(header >> 56) & 0xF;
    unsigned nsym = (unsigned)(header >> 43) & 0x7FF;
    if (model_seq_crc(header) != (int)(header & 0xFFFF))
        return 2;
    if (version != 1 || modulation > 10 || nsym < 1 || nsym > 2000)
        return 4;
    return 1;
}

/* Bit j of the header scrambling sequence: 9-bit LFSR from seed 0x1A3,
   output s[8], next state {s[7:0], s[8] ^ s[4]} */
int model_seq_scramble(int j)
{
    unsigned state = 0x1A3;
    int bit = 0;
    for (int step = 0; step <= j; step++) {
        bit = (int)((state >> 8) & 1u);
        state = ((state << 1) & 0x1FEu) | (((state >> 8) ^ (state >> 4)) & 1u);
    }
    return bit;
}

/* Index of the first raw sample after the received part of the frame */
unsigned model_seq_end_index(unsigned boundary, uint64_t header)
{
    unsigned nsym = (unsigned)(header >> 43) & 0x7FF;
    if (model_seq_status(header) != 1)
        return boundary + 4288u;
    return boundary + 4352u + 1088u * nsym - 64u;
}

#ifdef __cplusplus
}
#endif
