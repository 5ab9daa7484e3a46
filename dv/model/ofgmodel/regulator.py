# ============================================================================
# regulator.py
# (sigma, rho) token buckets and the stream bound
# ============================================================================

# Regulator sweep of the requirements as (sigma, num, den): every sigma from 1
# to 16 at rho = 0.2 (1/5 to 16/80) and at rho = 0.5 (1/2 to 16/32)
SWEEP = ([(sigma, sigma, 5 * sigma) for sigma in range(1, 17)] +
         [(sigma, sigma, 2 * sigma) for sigma in range(1, 17)])


class TokenBucket:
    """Cycle model of one regulator.

    Each cycle the fraction grows by num and a token is added when it reaches
    den. At sigma tokens the fraction is held at zero.
    """

    def __init__(self, sigma=0, num=0, den=1):
        self.sigma = sigma
        self.num = num
        self.den = den
        self.tokens = 0
        self.fraction = 0

    def set(self, sigma, num, den):
        self.sigma, self.num, self.den = sigma, num, den
        self.tokens = min(self.tokens, sigma)
        self.fraction = 0

    def tick(self):
        if self.tokens >= self.sigma:
            self.fraction = 0
            return
        self.fraction += self.num
        if self.fraction >= self.den:
            self.fraction -= self.den
            self.tokens += 1

    def take(self):
        if self.tokens == 0:
            return False
        self.tokens -= 1
        return True


def allowance(sigma, num, den, cycles):
    """Most triggers a regulator passes in any window of this many cycles."""
    return sigma + (num * cycles) // den


def window_violations(cycles, sigma, num, den):
    """Pairs (i, j) of handshakes whose window holds more than sigma + rho*t.

    cycles are the handshake cycles of one regulator's triggers, ascending.
    The window from handshake i to handshake j is cycles[j] - cycles[i] + 1
    cycles long and holds j - i + 1 triggers.
    """
    violations = []
    for first in range(len(cycles)):
        for last in range(first, len(cycles)):
            span = cycles[last] - cycles[first] + 1
            if last - first + 1 > allowance(sigma, num, den, span):
                violations.append((first, last))
                break
    return violations
