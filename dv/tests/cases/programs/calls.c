#include <stdint.h>

volatile int depth = 15;

__attribute__((noinline)) static uint32_t fib(int n)
{
    return n < 2 ? (uint32_t)n : fib(n - 1) + fib(n - 2);
}

__attribute__((noinline)) static uint32_t ackermann(uint32_t m, uint32_t n)
{
    if (m == 0)
        return n + 1;
    if (n == 0)
        return ackermann(m - 1, 1);
    return ackermann(m - 1, ackermann(m, n - 1));
}

__attribute__((noinline)) static int64_t twice(int64_t x) { return 2 * x; }
__attribute__((noinline)) static int64_t plus_three(int64_t x) { return x + 3; }
__attribute__((noinline)) static int64_t square(int64_t x) { return x * x; }
__attribute__((noinline)) static int64_t negate(int64_t x) { return -x; }

int64_t (*const operations[4])(int64_t) = {twice, plus_three, square, negate};

__attribute__((noinline)) static double weighted(double x, int n, double w)
{
    double result = 0.0;

    for (int i = 0; i < n; i++)
        result = result * w + x;
    return result;
}

int main(void)
{
    int n = depth;

    /* recursion against a loop */
    uint32_t previous = 0, current = 1;
    for (int i = 1; i < n; i++) {
        uint32_t next = previous + current;
        previous = current;
        current = next;
    }
    if (fib(n) != current)
        return 1;

    /* A(2, n) = 2n + 3 */
    if (ackermann(2, 3) != 9)
        return 2;

    /* indirect calls through a table */
    int64_t value = 1, direct = 1;
    for (int i = 0; i < 40; i++) {
        value = operations[i & 3](value) % 1000003;
        switch (i & 3) {
        case 0: direct = 2 * direct; break;
        case 1: direct = direct + 3; break;
        case 2: direct = direct * direct; break;
        default: direct = -direct; break;
        }
        direct %= 1000003;
    }
    if (value != direct)
        return 3;

    /* FP arguments and results across calls */
    if (weighted(1.0, 10, 2.0) != 1023.0)
        return 4;
    return 0;
}
