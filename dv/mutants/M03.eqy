# The mutant narrows the cast of the literal 31 to ExpW - 1 bits, which still holds it, and the
# comparison widens it back, so the rounding stage computes the same function
[collect *]
group *

[strategy sat]
use sat
depth 2
