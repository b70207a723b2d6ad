# The sum is taken at the width of the need either way. Every partition holds
# no state of its own, as every net keeps its match, so one step proves each.
[collect *]
join *

[strategy step]
use sat
depth 1
