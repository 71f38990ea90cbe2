def mask(width):
    return (1 << width) - 1


def wrap(value, width):
    return value & mask(width)


def signed(value, width):
    value &= mask(width)
    if value >> (width - 1):
        value -= 1 << width
    return value


def wrap_signed(value, width):
    return signed(value, width)


def saturate(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return min(max(value, low), high)


def saturate_unsigned(value, width):
    return min(max(value, 0), mask(width))


def clamp(value, low, high):
    return min(max(value, low), high)


def round_shift(value, shift):
    """value / 2**shift rounded half away from zero."""
    if shift <= 0:
        return value << -shift
    half = 1 << (shift - 1)
    if value >= 0:
        return (value + half) >> shift
    return -((-value + half) >> shift)


def floor_shift(value, shift):
    return value >> shift if shift >= 0 else value << -shift


def trunc_shift(value, shift):
    """value / 2**shift truncated towards zero."""
    if value >= 0:
        return value >> shift
    return -((-value) >> shift)


def round_div(numer, denom):
    """numer / denom rounded half away from zero, denom positive."""
    quotient, remainder = divmod(abs(numer), denom)
    if 2 * remainder >= denom:
        quotient += 1
    return quotient if numer >= 0 else -quotient


def trunc_div(numer, denom):
    quotient = abs(numer) // abs(denom)
    return quotient if (numer >= 0) == (denom > 0) else -quotient


def to_fixed(value, frac_bits):
    """float to integer with frac_bits fractional bits, half away from zero."""
    scaled = value * (1 << frac_bits)
    whole = int(abs(scaled) + 0.5)
    return whole if scaled >= 0 else -whole


def hex_word(value, width):
    return format(wrap(value, width), "0{}x".format((width + 3) // 4))
