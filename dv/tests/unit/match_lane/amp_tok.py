"""Field layout of amp_pkg::amp_tok_t: {is_match, len_lit[8:0], distance[15:0]}, 26 bits."""

TOK_DIST_W = 16
TOK_LEN_W = 9
TOK_W = 1 + TOK_LEN_W + TOK_DIST_W


def decode_tok(bits: int):
    """(is_match, len_or_literal, distance) of the token in the low TOK_W bits of ``bits``."""
    dist = bits & ((1 << TOK_DIST_W) - 1)
    len_lit = (bits >> TOK_DIST_W) & ((1 << TOK_LEN_W) - 1)
    is_match = (bits >> (TOK_DIST_W + TOK_LEN_W)) & 1
    return (is_match, len_lit, dist)
