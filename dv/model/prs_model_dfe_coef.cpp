#include "prs_model.h"

#if __has_include("prs_dfe_coef.h")
#include "prs_dfe_coef.h"
#define PRS_MODEL_HAVE_DFE_COEF 1
#else
#define PRS_MODEL_HAVE_DFE_COEF 0
#endif

namespace prs {

bool dfe_filters_available() { return PRS_MODEL_HAVE_DFE_COEF != 0; }

const DfeFilters &dfe_filters() {
  static const DfeFilters filters = [] {
    DfeFilters f;
#if PRS_MODEL_HAVE_DFE_COEF
    f.halfband.assign(kDfeHalfband, kDfeHalfband + kDfeHalfbandTaps);
    f.polyphase.assign(kDfePolyphase, kDfePolyphase + kDfePolyphaseTaps);
#endif
    return f;
  }();
  return filters;
}

}  // namespace prs
