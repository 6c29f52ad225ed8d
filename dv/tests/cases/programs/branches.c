#include <stdint.h>

#define COUNT 48

volatile uint32_t seed = 12345;
int32_t values[COUNT];

__attribute__((noinline)) static void fill(uint32_t state)
{
    for (int i = 0; i < COUNT; i++) {
        state = state * 1103515245u + 12345u;
        values[i] = (int32_t)(state >> 8) % 1000 - 500;
    }
}

__attribute__((noinline)) static void insertion_sort(int32_t *data, int n)
{
    for (int i = 1; i < n; i++) {
        int32_t key = data[i];
        int j = i - 1;
        while (j >= 0 && data[j] > key) {
            data[j + 1] = data[j];
            j--;
        }
        data[j + 1] = key;
    }
}

__attribute__((noinline)) static int binary_search(const int32_t *data, int n, int32_t key)
{
    int low = 0, high = n - 1;

    while (low <= high) {
        int middle = (low + high) >> 1;
        if (data[middle] == key)
            return middle;
        if (data[middle] < key)
            low = middle + 1;
        else
            high = middle - 1;
    }
    return -1;
}

/* dense switch, compiled to a jump table */
__attribute__((noinline)) static int32_t classify(int32_t value, int step)
{
    switch ((value + step) & 7) {
    case 0: return value + 1;
    case 1: return value ^ 0x55;
    case 2: return value * 3;
    case 3: return value - step;
    case 4: return value >> 1;
    case 5: return -value;
    case 6: return value & 0x3c;
    default: return value | 2;
    }
}

int main(void)
{
    int64_t sum_before = 0, sum_after = 0;

    fill(seed);
    for (int i = 0; i < COUNT; i++)
        sum_before += values[i];
    insertion_sort(values, COUNT);
    for (int i = 0; i < COUNT; i++) {
        sum_after += values[i];
        if (i > 0 && values[i - 1] > values[i])
            return 1;
    }
    if (sum_before != sum_after)
        return 2;

    for (int i = 0; i < COUNT; i++) {
        int found = binary_search(values, COUNT, values[i]);
        if (found < 0 || values[found] != values[i])
            return 3;
    }
    if (binary_search(values, COUNT, 100000) != -1)
        return 4;

    /* each case against its own formula */
    for (int step = 0; step < 64; step++) {
        int32_t value = values[step % COUNT];
        int32_t got = classify(value, step);
        int kind = (value + step) & 7;
        int32_t want = kind == 0 ? value + 1 : kind == 1 ? (value ^ 0x55)
            : kind == 2 ? value * 3 : kind == 3 ? value - step
            : kind == 4 ? (value >> 1) : kind == 5 ? -value
            : kind == 6 ? (value & 0x3c) : (value | 2);
        if (got != want)
            return 5;
    }
    return 0;
}
