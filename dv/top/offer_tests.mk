# Release offer scenarios

$(eval $(call TOP_TEST,offer_give_way,1))
$(eval $(call TOP_TEST_AS,top_offer_give_way_one,offer_give_way,1,one))
