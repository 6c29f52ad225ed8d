#include <stdint.h>

volatile uint64_t seed = 0x9e3779b97f4a7c15ull;

static const char check_text[] = "123456789";

__attribute__((noinline)) static uint32_t crc32(const char *data, int length)
{
    uint32_t crc = 0xffffffffu;

    for (int i = 0; i < length; i++) {
        crc ^= (uint8_t)data[i];
        for (int bit = 0; bit < 8; bit++)
            crc = (crc >> 1) ^ (0xedb88320u & -(crc & 1));
    }
    return ~crc;
}

__attribute__((noinline)) static uint64_t xorshift(uint64_t x)
{
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    return x;
}

__attribute__((noinline)) static int divide_identities(uint64_t x, int rounds)
{
    for (int i = 0; i < rounds; i++) {
        x = xorshift(x);
        int64_t a = (int64_t)x;
        int64_t b = (int64_t)(x >> 40) - 0x7fffff;
        int32_t c = (int32_t)(x >> 3);
        int32_t d = (int32_t)(x >> 50) + 1;

        if (b != 0 && a != (a / b) * b + a % b)
            return 1;
        if ((uint64_t)a != ((uint64_t)a / 7u) * 7u + (uint64_t)a % 7u)
            return 2;
        if (c != (c / d) * d + c % d)
            return 3;
        if ((uint32_t)(c * d) != (uint32_t)c * (uint32_t)d)
            return 4;
    }
    return 0;
}

__attribute__((noinline)) static uint64_t mixer(uint64_t x, int rounds)
{
    uint64_t sum = 0;

    for (int i = 0; i < rounds; i++) {
        x = xorshift(x);
        uint32_t low = (uint32_t)x;
        int32_t high = (int32_t)(x >> 32);
        sum += (x >> (i & 63)) | (x << ((64 - i) & 63));
        sum ^= (uint64_t)(int64_t)(high >> (i & 31));
        sum += low < (uint32_t)high ? 3 : (uint64_t)(int64_t)high * 5;
        sum -= (int64_t)x < 0 ? (x & 0xff) : (x | 0xf00);
        sum += ((unsigned __int128)x * sum) >> 64;
    }
    return sum;
}

int main(void)
{
    /* standard CRC-32 check value */
    if (crc32(check_text, 9) != 0xcbf43926u)
        return 1;

    if (divide_identities(seed, 300) != 0)
        return 2;

    /* value from a host build of the same function */
    if (mixer(seed, 200) != 0xdb63ec7059eeebe4ull)
        return 3;
    return 0;
}
