# The mutant changes only the default of execute_stage_o, and the four assignments below it set
# every field of the struct, so the whole module is one partition and a combinational proof suffices
[collect *]
group *

[strategy sat]
use sat
depth 5
