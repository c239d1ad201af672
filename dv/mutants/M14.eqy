# The mutant changes only a default that every field assignment below it overwrites, so the
# whole module is one partition and a combinational proof suffices
[collect *]
group *

[strategy sat]
use sat
depth 5
