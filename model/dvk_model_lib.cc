// Explicit instantiations of the model in both arithmetic builds
#include "dvk_cpr.h"
#include "dvk_ctl.h"
#include "dvk_dmp.h"
#include "dvk_foe.h"
#include "dvk_frm.h"
#include "dvk_meq.h"
#include "dvk_mup.h"
#include "dvk_rsm.h"
#include "dvk_ted.h"
#include "dvk_top.h"

namespace dvk {

template class Top<Fixed>;
template class Top<Float>;
template class Dmp<Fixed>;
template class Dmp<Float>;
template class Rsm<Fixed>;
template class Rsm<Float>;
template class Meq<Fixed>;
template class Meq<Float>;
template class Foe<Fixed>;
template class Foe<Float>;
template class Frm<Fixed>;
template class Frm<Float>;
template class Cpr<Fixed>;
template class Cpr<Float>;
template class Mup<Fixed>;
template class Mup<Float>;

}  // namespace dvk
